// Block and superblock state: valid counts, buckets, free pool, reserves, erase and block lookup.
module mm_blk
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,  // sizes the directory walk of a load
    // The swaps of a rebuild, and one superblock more for each reserve
    parameter int unsigned REBUILD_FLOOR = mm_swap_superblocks(
        CHANNELS, WAYS, PLANES, PAGES_PER_BLOCK, LOGICAL_PAGES
    ) + 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the block-table base and the critical watermark are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       xlt_blk_delta_valid,
    input  blk_delta_t                 xlt_blk_delta,
    output logic                       blk_xlt_delta_afull,
    input  logic                       gtd_blk_delta_valid,
    input  blk_delta_t                 gtd_blk_delta,
    output logic                       blk_gtd_delta_afull,
    input  logic                       alloc_blk_take_valid,
    output logic                       alloc_blk_take_ready,
    input  stream_e                    alloc_blk_take,
    output logic                       blk_alloc_grant_valid,
    output sb_grant_t                  blk_alloc_grant,
    input  logic                       alloc_blk_close_valid,
    input  sb_t                        alloc_blk_close,
    input  logic                       ckpt_blk_take_valid,
    output logic                       ckpt_blk_take_ready,
    output logic                       blk_ckpt_grant_valid,
    output sb_t                        blk_ckpt_grant,
    input  logic                       ckpt_blk_release_valid,
    output logic                       ckpt_blk_release_ready,
    input  sb_t                        ckpt_blk_release,
    input  logic                       sched_blk_pblock_req_valid,
    output logic                       sched_blk_pblock_req_ready,
    input  pblock_req_t                sched_blk_pblock_req,
    output logic                       blk_sched_pblock_rsp_valid,
    output pblock_rsp_t                blk_sched_pblock_rsp,
    output logic           [MM_SB_W:0] blk_sched_free_count,
    input  dram_addr_t                 csr_blk_bad_table_base,
    input  bad_count_t                 csr_blk_bad_table_count,
    input  logic                       csr_blk_format,
    input  logic                       csr_blk_format_busy,
    output logic                       blk_csr_format_done,
    input  logic                       rebuild_blk_format,
    output logic                       blk_rebuild_format_done,
    input  logic                       rebuild_blk_load,
    input  logic                       rebuild_blk_busy,
    output logic                       blk_rebuild_load_done,
    output logic                       blk_rebuild_sb_read_valid,
    output sb_t                        blk_rebuild_sb_read,
    input  rebuild_sb_t                rebuild_blk_sb_state,
    input  logic                       rebuild_blk_sb_erased,
    output logic                       blk_dram_ar_valid,
    input  logic                       blk_dram_ar_ready,
    output dram_a_t                    blk_dram_ar,
    input  logic                       dram_blk_r_valid,
    input  dram_r_t                    dram_blk_r,
    output logic                       blk_dram_aw_valid,
    input  logic                       blk_dram_aw_ready,
    output dram_a_t                    blk_dram_aw,
    output logic                       blk_dram_w_valid,
    input  logic                       blk_dram_w_ready,
    output dram_w_t                    blk_dram_w,
    input  logic                       dram_blk_b_valid,
    input  dram_b_t                    dram_blk_b,
    output irq_event_t                 blk_csr_irq,
    output logic                       blk_csr_init_done,
    output blk_gc_status_t             blk_gc_status,
    input  logic                       gc_blk_victim_req_valid,
    output logic                       gc_blk_victim_req_ready,
    input  victim_kind_e               gc_blk_victim_req,
    output logic                       blk_gc_victim_valid,
    output gc_victim_t                 blk_gc_victim,
    output logic                       blk_gc_zero_valid,
    output sb_t                        blk_gc_zero,
    output logic                       blk_ckpt_settled,
    output logic                       blk_gc_release_valid,
    input  logic                       gc_blk_release_ready,
    output gc_victim_t                 blk_gc_release,
    input  logic                       gc_blk_clear_valid,
    output logic                       gc_blk_clear_ready,
    input  sb_t                        gc_blk_clear,
    input  logic                       gc_blk_fence_valid,
    output logic                       gc_blk_fence_ready,
    input  sb_t                        gc_blk_fence,
    output logic                       blk_gc_fence_done_valid,
    output sb_t                        blk_gc_fence_done,
    input  logic                       gc_blk_erased_valid,
    output logic                       gc_blk_erased_ready,
    input  gc_erased_t                 gc_blk_erased,
    input  logic                       fail_blk_busy,
    input  logic                       fail_blk_remap_valid,
    output logic                       fail_blk_remap_ready,
    input  fail_remap_t                fail_blk_remap,
    output logic                       blk_fail_remap_entry_valid,
    input  logic                       fail_blk_remap_write,
    output logic                       blk_fail_remap_done_valid,
    output remap_result_e              blk_fail_remap_done,
    output blk_map_t                   blk_fail_remap_map,
    input  logic                       fail_blk_retire_valid,
    input  sb_t                        fail_blk_retire,
    input  logic                       fail_blk_summary_valid,
    input  sb_t                        fail_blk_summary,
    output logic                       blk_fail_format_start,
    output logic                       blk_fail_factory_valid,
    output blk_spare_t                 blk_fail_factory,
    output logic                       blk_fail_retired_valid,
    output sb_t                        blk_fail_retired,
    input  logic                       fail_blk_retired_ack,
    output epoch_t                     blk_epoch,
    input  epoch_event_t               xlt_blk_epoch_inc,
    input  epoch_event_t               gtd_blk_epoch_inc,
    input  epoch_event_t   [      1:0] cmd_blk_epoch_dec,
    input  epoch_event_t   [      1:0] mshr_blk_epoch_dec
);

  // GEOMETRY
  localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1;
  localparam int unsigned DELTA_IDS = 8;  // read and write ids 0 to 7 belong to the deltas
  localparam int unsigned FORMAT_ID = 16;  // write id of format bursts
  localparam int unsigned ERASE_IDS = 24;  // ids 24 to 31 belong to the erase step
  localparam int unsigned TABLE_ID = 32;  // read id of the bad-block table
  localparam int unsigned LOAD_ID = 33;  // read id of the load after a rebuild

  logic hold;
  logic sweep_start;
  logic pool_sweep_start;
  logic load_sweep_start;
  logic load_sweep;
  logic count_sweep_start;
  logic pool_start;
  logic format_keep;
  logic retired_write;
  logic [SB_W-1:0] retired_write_sb;
  logic retired_write_bit;
  logic init_done_q;
  logic load_busy;
  logic load_ar_valid;
  logic load_ar_ready;
  dram_a_t load_ar;
  logic pool_load_valid;
  logic pool_load_ready;
  logic [SB_W-1:0] pool_load_sb;
  sb_info_t pool_load_info;
  logic count_load_valid;
  logic count_load_ready;
  logic [SB_W-1:0] count_load_sb;
  logic count_load_closed;
  stream_e count_load_stream;
  logic [MM_ERASE_W-1:0] count_load_erase;
  logic [MM_SBCOUNT_W-1:0] count_load_count;

  // SUBUNITS
  localparam int unsigned QUEUE_COUNT_W = $clog2(2 * MM_DELTA_MARGIN + 1);
  localparam int unsigned OP_COUNT_W = $clog2(8 + 1);

  logic delta_quiet;
  logic delta_ar_valid;
  logic delta_ar_ready;
  dram_a_t delta_ar;
  logic delta_aw_valid;
  logic delta_aw_ready;
  dram_a_t delta_aw;
  logic delta_w_valid;
  logic delta_w_ready;
  dram_w_t delta_w;
  logic count_sweep_done;
  logic count_idle;
  logic pool_sweep_done;
  logic pool_quiet;
  logic pool_empty;
  logic pblock_sweep_done;
  logic format_remap_valid;
  logic format_remap_ready;
  blk_remap_t format_remap;
  logic format_remap_idle;
  logic bitmap_valid;
  logic bitmap_ready;
  blk_remap_t bitmap;
  logic pblock_remap_valid;
  logic pblock_remap_ready;
  blk_remap_t pblock_remap;
  logic load_remap_valid;
  logic load_remap_ready;
  blk_remap_t load_remap;
  logic format_factory_valid;
  blk_spare_t format_factory;
  logic load_factory_valid;
  blk_spare_t load_factory;
  logic load_summary_valid;
  logic [SB_W-1:0] load_summary_sb;
  logic pblock_quiet;
  logic pblock_ar_valid;
  logic pblock_ar_ready;
  dram_a_t pblock_ar;
  logic bucket_quiet;
  logic erase_quiet;
  logic erase_ar_valid;
  logic erase_ar_ready;
  dram_a_t erase_ar;
  logic erase_aw_valid;
  logic erase_aw_ready;
  dram_a_t erase_aw;
  logic erase_w_valid;
  logic erase_w_ready;
  dram_w_t erase_w;
  logic delta_r_valid;
  logic pblock_r_valid;
  logic erase_r_valid;
  logic delta_b_valid;
  logic erase_b_valid;

  assign delta_r_valid = dram_blk_r_valid && dram_blk_r.id < MM_DRAM_LID_W'(DELTA_IDS);
  assign pblock_r_valid = dram_blk_r_valid && dram_blk_r.id >= MM_DRAM_LID_W'(DELTA_IDS) &&
      dram_blk_r.id < MM_DRAM_LID_W'(ERASE_IDS);
  assign erase_r_valid = dram_blk_r_valid && dram_blk_r.id >= MM_DRAM_LID_W'(ERASE_IDS) &&
      dram_blk_r.id < MM_DRAM_LID_W'(TABLE_ID);
  assign delta_b_valid = dram_blk_b_valid && dram_blk_b.id < MM_DRAM_LID_W'(DELTA_IDS);
  assign erase_b_valid = dram_blk_b_valid && dram_blk_b.id >= MM_DRAM_LID_W'(ERASE_IDS);

  // Delta path to the count pipeline
  logic count_allow;
  logic count_issue;
  logic [SB_W-1:0] count_sb;
  logic count_dec;
  logic [2:0] count_amount;
  logic [QUEUE_COUNT_W-1:0] xlt_queued;
  logic xlt_pop;
  logic [QUEUE_COUNT_W-1:0] gtd_queued;
  logic gtd_pop;

  // Erase step against the delta lines
  logic [OP_COUNT_W-1:0] op_queued;
  logic op_pop;
  logic guard_valid;
  logic [SB_W-1:0] guard_sb;
  logic guard_lines_busy;
  logic table_active;
  logic [3:0] line_reads;
  logic erase_op_valid;
  logic erase_op_ready;
  logic [SB_W-1:0] erase_op_sb;
  logic erase_op_done;
  logic [MM_ERASE_W-1:0] erase_op_count;
  logic release_valid;
  logic release_ready;
  logic [SB_W-1:0] release_sb;

  // Closes, victims and bucket events
  logic close_op_valid;
  logic close_op_ready;
  logic [SB_W-1:0] close_op_sb;
  stream_e close_op_stream;
  logic [MM_ERASE_W-1:0] close_op_erase;
  logic pick_hold;
  logic victim_op_valid;
  logic victim_op_ready;
  logic [SB_W-1:0] victim_op_sb;
  logic victim_op_done;
  stream_e victim_op_stream;
  logic [MM_SBCOUNT_W-1:0] victim_op_count;
  logic [7:0] victim_op_bucket;
  logic [MM_ERASE_W-1:0] victim_op_erase;
  logic event_valid;
  logic event_link;
  logic [SB_W-1:0] event_sb;
  logic event_map;
  logic [7:0] event_from;
  logic [7:0] event_to;
  logic [MM_ERASE_W-1:0] event_erase;
  logic event_afull;
  logic mark_valid;
  logic [SB_W-1:0] mark_sb;
  logic mark_busy;

  mm_blk_delta #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS)
  ) u_delta (
      .clk                (clk),
      .rst_n              (rst_n),
      .blk_base           (cfg.blk_base),
      .xlt_blk_delta_valid(xlt_blk_delta_valid),
      .xlt_blk_delta      (xlt_blk_delta),
      .blk_xlt_delta_afull(blk_xlt_delta_afull),
      .gtd_blk_delta_valid(gtd_blk_delta_valid),
      .gtd_blk_delta      (gtd_blk_delta),
      .blk_gtd_delta_afull(blk_gtd_delta_afull),
      .hold               (hold),
      .quiet              (delta_quiet),
      .count_allow        (count_allow),
      .count_issue        (count_issue),
      .count_sb           (count_sb),
      .count_dec          (count_dec),
      .count_amount       (count_amount),
      .xlt_queued         (xlt_queued),
      .xlt_pop            (xlt_pop),
      .gtd_queued         (gtd_queued),
      .gtd_pop            (gtd_pop),
      .op_queued          (op_queued),
      .op_pop             (op_pop),
      .guard_valid        (guard_valid),
      .guard_sb           (guard_sb),
      .guard_lines_busy   (guard_lines_busy),
      .table_active       (table_active),
      .line_reads         (line_reads),
      .ar_valid           (delta_ar_valid),
      .ar_ready           (delta_ar_ready),
      .ar                 (delta_ar),
      .r_valid            (delta_r_valid),
      .r                  (dram_blk_r),
      .aw_valid           (delta_aw_valid),
      .aw_ready           (delta_aw_ready),
      .aw                 (delta_aw),
      .w_valid            (delta_w_valid),
      .w_ready            (delta_w_ready),
      .w                  (delta_w),
      .b_valid            (delta_b_valid),
      .b                  (dram_blk_b)
  );

  mm_blk_count #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .QUEUE_COUNT_W  (QUEUE_COUNT_W)
  ) u_count (
      .clk               (clk),
      .rst_n             (rst_n),
      .hold              (hold),
      .sweep_start       (count_sweep_start),
      .sweep_done        (count_sweep_done),
      .idle              (count_idle),
      .delta_allow       (count_allow),
      .delta_issue       (count_issue),
      .delta_sb          (count_sb),
      .delta_dec         (count_dec),
      .delta_amount      (count_amount),
      .xlt_queued        (xlt_queued),
      .xlt_pop           (xlt_pop),
      .xlt_push          (xlt_blk_delta_valid),
      .gtd_queued        (gtd_queued),
      .gtd_pop           (gtd_pop),
      .gtd_push          (gtd_blk_delta_valid),
      .close_valid       (close_op_valid),
      .close_ready       (close_op_ready),
      .close_sb          (close_op_sb),
      .close_stream      (close_op_stream),
      .close_erase       (close_op_erase),
      .load_valid        (count_load_valid),
      .load_ready        (count_load_ready),
      .load_sb           (count_load_sb),
      .load_closed       (count_load_closed),
      .load_stream       (count_load_stream),
      .load_erase        (count_load_erase),
      .load_count        (count_load_count),
      .pick_hold         (pick_hold),
      .victim_valid      (victim_op_valid),
      .victim_ready      (victim_op_ready),
      .victim_sb         (victim_op_sb),
      .victim_done       (victim_op_done),
      .victim_stream     (victim_op_stream),
      .victim_count      (victim_op_count),
      .victim_bucket     (victim_op_bucket),
      .victim_erase      (victim_op_erase),
      .gc_blk_clear_valid(gc_blk_clear_valid),
      .gc_blk_clear_ready(gc_blk_clear_ready),
      .gc_blk_clear      (gc_blk_clear),
      .erase_valid       (erase_op_valid),
      .erase_ready       (erase_op_ready),
      .erase_sb          (erase_op_sb),
      .erase_done        (erase_op_done),
      .erase_count       (erase_op_count),
      .event_valid       (event_valid),
      .event_link        (event_link),
      .event_sb          (event_sb),
      .event_map         (event_map),
      .event_from        (event_from),
      .event_to          (event_to),
      .event_erase       (event_erase),
      .event_afull       (event_afull),
      .blk_gc_zero_valid (blk_gc_zero_valid),
      .blk_gc_zero       (blk_gc_zero)
  );

  // VICTIM ANSWER
  // The answer waits a cycle for the summary mark of the victim
  logic       bucket_victim_valid;
  gc_victim_t bucket_victim;
  logic       summary_lost;
  logic       victim_valid_q;
  gc_victim_t victim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_valid_q <= 1'b0;
    end else begin
      victim_valid_q <= bucket_victim_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_victim_valid) begin
      victim_q <= bucket_victim;
    end
  end

  always_comb begin
    blk_gc_victim = victim_q;
    blk_gc_victim.summary_lost = victim_q.found && summary_lost;
  end

  assign blk_gc_victim_valid = victim_valid_q;

  mm_blk_bucket #(
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_bucket (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hold                   (hold),
      .swept                  (init_done_q),
      .sweep_start            (count_sweep_start),
      .quiet                  (bucket_quiet),
      .event_valid            (event_valid),
      .event_link             (event_link),
      .event_sb               (event_sb),
      .event_map              (event_map),
      .event_from             (event_from),
      .event_to               (event_to),
      .event_erase            (event_erase),
      .event_afull            (event_afull),
      .count_idle             (count_idle),
      .close_accept           (alloc_blk_close_valid),
      .close_issue            (close_op_valid && close_op_ready),
      .pick_hold              (pick_hold),
      .victim_valid           (victim_op_valid),
      .victim_ready           (victim_op_ready),
      .victim_sb              (victim_op_sb),
      .victim_done            (victim_op_done),
      .victim_stream          (victim_op_stream),
      .victim_count           (victim_op_count),
      .victim_bucket          (victim_op_bucket),
      .victim_erase           (victim_op_erase),
      .gc_blk_victim_req_valid(gc_blk_victim_req_valid),
      .gc_blk_victim_req_ready(gc_blk_victim_req_ready),
      .gc_blk_victim_req      (gc_blk_victim_req),
      .blk_gc_victim_valid    (bucket_victim_valid),
      .blk_gc_victim          (bucket_victim),
      .mark_valid             (mark_valid),
      .mark_sb                (mark_sb),
      .mark_busy              (mark_busy),
      .closed_any             (blk_gc_status.closed_any),
      .closed_min             (blk_gc_status.closed_min),
      .map_closed             (blk_gc_status.map_closed)
  );

  // CHECKPOINT SUPERBLOCKS
  logic [SB_W-1:0] ckpt_grant_sb;
  logic [SB_W-1:0] ckpt_victim_sb;
  logic [MM_ERASE_W-1:0] ckpt_victim_erase;

  // FORMAT WAIT
  // From the format write to its release no victim starts, so the pool only shrinks. Takes may
  // then draw the floor, and host takes pass the critical watermark, because the format waits for
  // every stream that takes and sweeps the pool afterwards.
  logic format_released_q;
  logic format_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_released_q <= 1'b0;
    end else if (csr_blk_format) begin
      format_released_q <= 1'b1;
    end else if (!csr_blk_format_busy) begin
      format_released_q <= 1'b0;
    end
  end

  assign format_waiting = csr_blk_format_busy && !csr_blk_format && !format_released_q;

  mm_blk_pool #(
      .SUPERBLOCKS  (SUPERBLOCKS),
      .REBUILD_FLOOR(REBUILD_FLOOR)
  ) u_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .free_critical        (cfg.free_critical),
      .rebuild              (rebuild_blk_busy),
      .format_waiting       (format_waiting),
      .alloc_blk_take_valid (alloc_blk_take_valid),
      .alloc_blk_take_ready (alloc_blk_take_ready),
      .alloc_blk_take       (alloc_blk_take),
      .blk_alloc_grant_valid(blk_alloc_grant_valid),
      .blk_alloc_grant      (blk_alloc_grant),
      .alloc_blk_close_valid(alloc_blk_close_valid),
      .alloc_blk_close      (alloc_blk_close),
      .close_op_valid       (close_op_valid),
      .close_op_ready       (close_op_ready),
      .close_op_sb          (close_op_sb),
      .close_op_stream      (close_op_stream),
      .close_op_erase       (close_op_erase),
      .mark_valid           (mark_valid),
      .mark_sb              (mark_sb),
      .mark_busy            (mark_busy),
      .release_valid        (release_valid),
      .release_ready        (release_ready),
      .release_sb           (release_sb),
      .free_count           (blk_sched_free_count),
      .free_any             (blk_gc_status.free_any),
      .free_max             (blk_gc_status.free_max),
      .map_reserve_open     (blk_gc_status.map_reserve_open),
      .ckpt_take_valid      (ckpt_blk_take_valid),
      .ckpt_take_ready      (ckpt_blk_take_ready),
      .ckpt_grant_valid     (blk_ckpt_grant_valid),
      .ckpt_grant_sb        (ckpt_grant_sb),
      .ckpt_release_valid   (ckpt_blk_release_valid),
      .ckpt_release_ready   (ckpt_blk_release_ready),
      .ckpt_release_sb      (ckpt_blk_release),
      .ckpt_victim_valid    (blk_gc_release_valid),
      .ckpt_victim_ready    (gc_blk_release_ready),
      .ckpt_victim_sb       (ckpt_victim_sb),
      .ckpt_victim_erase    (ckpt_victim_erase),
      .pool_empty           (pool_empty),
      .hold                 (hold),
      .sweep_keep           (format_keep),
      .retired_write        (retired_write),
      .retired_write_sb     (retired_write_sb),
      .retired_write_bit    (retired_write_bit),
      .sweep_start          (pool_start),
      .sweep_done           (pool_sweep_done),
      .sweep_load           (load_sweep),
      .load_valid           (pool_load_valid),
      .load_ready           (pool_load_ready),
      .load_sb              (pool_load_sb),
      .load_info            (pool_load_info),
      .quiet                (pool_quiet)
  );

  // Released checkpoint superblocks go to mm_gc as victims with no valid slot

  assign blk_ckpt_grant = sb_t'(ckpt_grant_sb);
  assign blk_gc_release = '{
          found: 1'b1,
          kind: VICTIM_DATA,
          sb: sb_t'(ckpt_victim_sb),
          stream: STREAM_HOT,
          valid: '0,
          erase: ckpt_victim_erase,
          summary_lost: 1'b0
      };

  mm_blk_erase #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS),
      .ID_BASE    (ERASE_IDS),
      .OP_COUNT_W (OP_COUNT_W)
  ) u_erase (
      .clk                (clk),
      .rst_n              (rst_n),
      .blk_base           (cfg.blk_base),
      .hold               (hold),
      .swept              (init_done_q),
      .sweep_start        (sweep_start),
      .quiet              (erase_quiet),
      .gc_blk_erased_valid(gc_blk_erased_valid),
      .gc_blk_erased_ready(gc_blk_erased_ready),
      .gc_blk_erased      (gc_blk_erased),
      .fail_busy          (fail_blk_busy),
      .fail_remap_valid   (fail_blk_remap_valid),
      .fail_remap_ready   (fail_blk_remap_ready),
      .fail_remap         (fail_blk_remap),
      .remap_entry_valid  (blk_fail_remap_entry_valid),
      .remap_write        (fail_blk_remap_write),
      .remap_done_valid   (blk_fail_remap_done_valid),
      .remap_done         (blk_fail_remap_done),
      .remap_entry        (blk_fail_remap_map),
      .bitmap_valid       (bitmap_valid),
      .bitmap_ready       (bitmap_ready),
      .bitmap             (bitmap),
      .retire_valid       (fail_blk_retire_valid),
      .retire_sb          (fail_blk_retire),
      .retired_valid      (blk_fail_retired_valid),
      .retired_sb         (blk_fail_retired),
      .retired_ack        (fail_blk_retired_ack),
      .summary_valid      (fail_blk_summary_valid || load_summary_valid),
      .summary_sb         (load_summary_valid ? sb_t'(load_summary_sb) : fail_blk_summary),
      .summary_read       (bucket_victim_valid),
      .summary_read_sb    (bucket_victim.sb),
      .summary_bit        (summary_lost),
      .erase_valid        (erase_op_valid),
      .erase_ready        (erase_op_ready),
      .erase_sb           (erase_op_sb),
      .erase_done         (erase_op_done),
      .erase_count        (erase_op_count),
      .op_queued          (op_queued),
      .op_pop             (op_pop),
      .guard_valid        (guard_valid),
      .guard_sb           (guard_sb),
      .guard_lines_busy   (guard_lines_busy),
      .table_active       (table_active),
      .delta_reads        (line_reads),
      .release_valid      (release_valid),
      .release_ready      (release_ready),
      .release_sb         (release_sb),
      .ar_valid           (erase_ar_valid),
      .ar_ready           (erase_ar_ready),
      .ar                 (erase_ar),
      .r_valid            (erase_r_valid),
      .r                  (dram_blk_r),
      .aw_valid           (erase_aw_valid),
      .aw_ready           (erase_aw_ready),
      .aw                 (erase_aw),
      .w_valid            (erase_w_valid),
      .w_ready            (erase_w_ready),
      .w                  (erase_w),
      .b_valid            (erase_b_valid)
  );

  mm_blk_epoch u_epoch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .blk_epoch              (blk_epoch),
      .xlt_blk_epoch_inc      (xlt_blk_epoch_inc),
      .gtd_blk_epoch_inc      (gtd_blk_epoch_inc),
      .cmd_blk_epoch_dec      (cmd_blk_epoch_dec),
      .mshr_blk_epoch_dec     (mshr_blk_epoch_dec),
      .gc_blk_fence_valid     (gc_blk_fence_valid),
      .gc_blk_fence_ready     (gc_blk_fence_ready),
      .gc_blk_fence           (gc_blk_fence),
      .blk_gc_fence_done_valid(blk_gc_fence_done_valid),
      .blk_gc_fence_done      (blk_gc_fence_done)
  );

  assign blk_fail_format_start = sweep_start;

  // BITMAP SETS
  // A format and a load run only while the erase step is quiet, and never together, so their
  // remaps never meet a run-time one or each other.
  assign pblock_remap_valid = format_remap_valid || load_remap_valid || bitmap_valid;
  assign pblock_remap = format_remap_valid ? format_remap :
      (load_remap_valid ? load_remap : bitmap);
  assign format_remap_ready = pblock_remap_ready;
  assign load_remap_ready = pblock_remap_ready && !format_remap_valid;
  assign bitmap_ready = pblock_remap_ready && !format_remap_valid && !load_remap_valid;

  // Spares named by the format and by the load, counted by mm_fail
  assign blk_fail_factory_valid = format_factory_valid || load_factory_valid;
  assign blk_fail_factory = format_factory_valid ? format_factory : load_factory;

  mm_blk_pblock #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS),
      .ID_BASE    (DELTA_IDS)
  ) u_pblock (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .blk_base                  (cfg.blk_base),
      .sched_blk_pblock_req_valid(sched_blk_pblock_req_valid),
      .sched_blk_pblock_req_ready(sched_blk_pblock_req_ready),
      .sched_blk_pblock_req      (sched_blk_pblock_req),
      .blk_sched_pblock_rsp_valid(blk_sched_pblock_rsp_valid),
      .blk_sched_pblock_rsp      (blk_sched_pblock_rsp),
      .csr_blk_remap_valid       (pblock_remap_valid),
      .remap_ready               (pblock_remap_ready),
      .csr_blk_remap             (pblock_remap),
      .remap_idle                (format_remap_idle),
      .hold                      (hold),
      .sweep_start               (sweep_start),
      .sweep_done                (pblock_sweep_done),
      .quiet                     (pblock_quiet),
      .ar_valid                  (pblock_ar_valid),
      .ar_ready                  (pblock_ar_ready),
      .ar                        (pblock_ar),
      .r_valid                   (pblock_r_valid),
      .r                         (dram_blk_r)
  );

  // READ ADDRESS
  // Round robin over block lookups, delta lines, the erase step and the table walks. The format
  // and the load never run together, so they share one source. The winner stays
  // selected until its request is taken, so the channel holds steady.
  localparam int unsigned AR_SOURCES = 4;

  logic format_ar_valid;
  logic format_ar_ready;
  dram_a_t format_ar;
  logic table_ar_valid;
  dram_a_t table_ar;

  assign table_ar_valid = load_busy ? load_ar_valid : format_ar_valid;
  assign table_ar = load_busy ? load_ar : format_ar;

  logic [AR_SOURCES-1:0] ar_request;
  logic ar_grant_valid;
  logic [AR_SOURCES-1:0] ar_grant;
  logic [1:0] ar_grant_index;
  logic ar_lock_q;
  logic [1:0] ar_lock_index_q;
  logic [1:0] ar_index;
  logic ar_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic [AR_SOURCES-1:0] ar_grant_onehot;
  // verilator lint_on UNUSEDSIGNAL

  assign ar_request = {table_ar_valid, erase_ar_valid, delta_ar_valid, pblock_ar_valid};
  assign ar_fire = blk_dram_ar_valid && blk_dram_ar_ready;

  mm_rr_arb #(
      .REQUESTERS(AR_SOURCES)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_request),
      .accept     (ar_fire),
      .grant_valid(ar_grant_valid),
      .grant      (ar_grant_onehot),
      .grant_index(ar_grant_index)
  );

  assign ar_index = ar_lock_q ? ar_lock_index_q : ar_grant_index;
  assign blk_dram_ar_valid = ar_lock_q || ar_grant_valid;

  always_comb begin
    ar_grant = '0;
    ar_grant[ar_index] = blk_dram_ar_valid;
    unique case (ar_index)
      2'd0: blk_dram_ar = pblock_ar;
      2'd1: blk_dram_ar = delta_ar;
      2'd2: blk_dram_ar = erase_ar;
      default: blk_dram_ar = table_ar;
    endcase
  end

  assign pblock_ar_ready = ar_grant[0] && blk_dram_ar_ready;
  assign delta_ar_ready  = ar_grant[1] && blk_dram_ar_ready;
  assign erase_ar_ready  = ar_grant[2] && blk_dram_ar_ready;
  assign format_ar_ready = ar_grant[3] && blk_dram_ar_ready && !load_busy;
  assign load_ar_ready   = ar_grant[3] && blk_dram_ar_ready && load_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_lock_q <= 1'b0;
      ar_lock_index_q <= '0;
    end else begin
      ar_lock_q <= blk_dram_ar_valid && !blk_dram_ar_ready;
      ar_lock_index_q <= ar_index;
    end
  end

  // FORMAT
  logic format_request;
  logic format_done;
  logic format_rebuild_q;  // the running format was asked for by the rebuild
  logic all_quiet;
  logic all_swept;
  logic format_busy;
  logic format_owns_write;
  logic format_aw_valid;
  dram_a_t format_address;
  logic format_w_valid;
  dram_w_t format_write;

  // Entry writes of an erase step or a remap whose record may be acknowledged are all answered
  assign blk_ckpt_settled = erase_quiet && !fail_blk_busy && !fail_blk_remap_valid;

  assign all_quiet = delta_quiet && pool_quiet && pblock_quiet && bucket_quiet && erase_quiet &&
      count_idle;
  assign all_swept = count_sweep_done && pool_sweep_done && pblock_sweep_done;
  assign hold = format_busy || !init_done_q;

  // The rebuild asks for the same format as the register and gets its own done pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_rebuild_q <= 1'b0;
    end else if (format_request && !format_busy) begin
      format_rebuild_q <= rebuild_blk_format;
    end
  end

  assign format_request = csr_blk_format || rebuild_blk_format;
  assign blk_csr_format_done = format_done && !format_rebuild_q;
  assign blk_rebuild_format_done = format_done && format_rebuild_q;

  mm_blk_format #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS),
      .FORMAT_ID  (FORMAT_ID),
      .TABLE_ID   (TABLE_ID)
  ) u_format (
      .clk                (clk),
      .rst_n              (rst_n),
      .blk_base           (cfg.blk_base),
      .bad_table_base     (csr_blk_bad_table_base),
      .bad_table_count    (csr_blk_bad_table_count),
      .csr_blk_format     (format_request),
      .keep               (cfg.format_keep),
      .remap_valid        (format_remap_valid),
      .remap_ready        (format_remap_ready),
      .remap              (format_remap),
      .remap_idle         (format_remap_idle),
      .factory_valid      (format_factory_valid),
      .factory            (format_factory),
      .keep_q             (format_keep),
      .pool_sweep_start   (pool_sweep_start),
      .retired_write      (retired_write),
      .retired_write_sb   (retired_write_sb),
      .retired_write_bit  (retired_write_bit),
      .init_done          (init_done_q),
      .all_quiet          (all_quiet),
      .all_swept          (all_swept),
      .busy               (format_busy),
      .sweep_start        (sweep_start),
      .owns_write         (format_owns_write),
      .blk_csr_format_done(format_done),
      .ar_valid           (format_ar_valid),
      .ar_ready           (format_ar_ready),
      .ar                 (format_ar),
      .r_valid            (dram_blk_r_valid),
      .r                  (dram_blk_r),
      .aw_valid           (format_aw_valid),
      .aw_ready           (blk_dram_aw_ready),
      .aw                 (format_address),
      .w_valid            (format_w_valid),
      .w_ready            (blk_dram_w_ready),
      .w                  (format_write),
      .b_valid            (dram_blk_b_valid),
      .b_id               (dram_blk_b.id)
  );

  // WRITE PORT
  // Format bursts never overlap other writes, because a format starts only when every subunit is
  // quiet. Delta and erase writes are single beats, and the port stays with one of them until both
  // its address and its data have gone, so the data follows the address order.
  logic write_lock_q;
  logic write_erase_q;
  logic write_erase;
  logic write_aw_sent_q;
  logic write_w_sent_q;
  logic write_aw_done;
  logic write_w_done;
  logic table_aw_valid;
  logic table_w_valid;

  assign write_erase = write_lock_q ? write_erase_q : erase_aw_valid;
  assign table_aw_valid = write_erase ? erase_aw_valid : delta_aw_valid;
  assign table_w_valid = write_erase ? erase_w_valid : delta_w_valid;
  assign write_aw_done = write_aw_sent_q || (table_aw_valid && blk_dram_aw_ready);
  assign write_w_done = write_w_sent_q || (table_w_valid && blk_dram_w_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_lock_q <= 1'b0;
      write_erase_q <= 1'b0;
      write_aw_sent_q <= 1'b0;
      write_w_sent_q <= 1'b0;
    end else if (!format_owns_write) begin
      if (write_aw_done && write_w_done) begin
        write_lock_q <= 1'b0;
        write_aw_sent_q <= 1'b0;
        write_w_sent_q <= 1'b0;
      end else if (table_aw_valid || table_w_valid || write_lock_q) begin
        write_lock_q <= 1'b1;
        write_erase_q <= write_erase;
        write_aw_sent_q <= write_aw_done;
        write_w_sent_q <= write_w_done;
      end
    end
  end

  always_comb begin
    if (format_owns_write) begin
      blk_dram_aw_valid = format_aw_valid;
      blk_dram_aw = format_address;
      blk_dram_w_valid = format_w_valid;
      blk_dram_w = format_write;
    end else begin
      blk_dram_aw_valid = table_aw_valid && !write_aw_sent_q;
      blk_dram_aw = write_erase ? erase_aw : delta_aw;
      blk_dram_w_valid = table_w_valid && !write_w_sent_q;
      blk_dram_w = write_erase ? erase_w : delta_w;
    end
  end

  assign delta_aw_ready = !format_owns_write && !write_erase && blk_dram_aw_ready &&
      !write_aw_sent_q;
  assign delta_w_ready = !format_owns_write && !write_erase && blk_dram_w_ready && !write_w_sent_q;
  assign erase_aw_ready = !format_owns_write && write_erase && blk_dram_aw_ready &&
      !write_aw_sent_q;
  assign erase_w_ready = !format_owns_write && write_erase && blk_dram_w_ready && !write_w_sent_q;

  // LOAD AFTER A REBUILD
  mm_blk_load #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .LOAD_ID        (LOAD_ID)
  ) u_load (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dir_base                 (cfg.dir_base),
      .blk_base                 (cfg.blk_base),
      .rebuild_blk_load         (rebuild_blk_load),
      .blk_rebuild_load_done    (blk_rebuild_load_done),
      .blk_rebuild_sb_read_valid(blk_rebuild_sb_read_valid),
      .blk_rebuild_sb_read      (blk_rebuild_sb_read),
      .rebuild_blk_sb_state     (rebuild_blk_sb_state),
      .rebuild_blk_sb_erased    (rebuild_blk_sb_erased),
      .all_quiet                (all_quiet && !format_busy),
      .load_quiet               (pool_quiet && count_idle && bucket_quiet),
      .count_swept              (count_sweep_done),
      .pool_swept               (pool_sweep_done),
      .busy                     (load_busy),
      .sweep_start              (load_sweep_start),
      .sweep_load               (load_sweep),
      .pool_load_valid          (pool_load_valid),
      .pool_load_ready          (pool_load_ready),
      .pool_load_sb             (pool_load_sb),
      .pool_load_info           (pool_load_info),
      .count_load_valid         (count_load_valid),
      .count_load_ready         (count_load_ready),
      .count_load_sb            (count_load_sb),
      .count_load_closed        (count_load_closed),
      .count_load_stream        (count_load_stream),
      .count_load_erase         (count_load_erase),
      .count_load_count         (count_load_count),
      .remap_valid              (load_remap_valid),
      .remap_ready              (load_remap_ready),
      .remap                    (load_remap),
      .remap_idle               (format_remap_idle),
      .factory_valid            (load_factory_valid),
      .factory                  (load_factory),
      .summary_valid            (load_summary_valid),
      .summary_sb               (load_summary_sb),
      .ar_valid                 (load_ar_valid),
      .ar_ready                 (load_ar_ready),
      .ar                       (load_ar),
      .r_valid                  (dram_blk_r_valid),
      .r                        (dram_blk_r)
  );

  // Only the count pipeline, the bucket lists and the pool are swept for a load. The bitmap and the
  // spare counts of mm_fail keep their state, and the load sets the bits and reports the spares of
  // the remapped entries it reads.
  assign count_sweep_start = sweep_start || load_sweep_start;
  assign pool_start = pool_sweep_start || load_sweep_start;

  // INITIALIZATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (all_swept && !format_busy) begin
      init_done_q <= 1'b1;
    end
  end

  assign blk_csr_init_done = init_done_q;

  // INTERRUPTS
  always_comb begin
    blk_csr_irq = '0;
    blk_csr_irq.pool_empty = pool_empty;
  end

endmodule
