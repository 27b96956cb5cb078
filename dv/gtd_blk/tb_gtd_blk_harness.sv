// Directory and block units at one geometry, with their DRAM models, drivers and reference model.
module tb_gtd_blk_harness
  import mm_pkg::*;
#(
    parameter string NAME = "small",
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned PLANES = 4,
    parameter int unsigned PAGES_PER_BLOCK = 16,
    parameter int unsigned SUPERBLOCKS = 64,
    parameter int unsigned LOGICAL_PAGES = 20_000_000,
    parameter int unsigned REBUILD_FLOOR = 0  // the pool model below has no floor
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned BLOCKS = SUPERBLOCKS * DIES * PLANES;
  localparam int unsigned BLOCK_SLOTS = PAGES_PER_BLOCK * 4;
  localparam int unsigned SB_SLOTS = BLOCK_SLOTS * DIES * PLANES;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + 4095) / 4096;
  localparam int unsigned PLANE_PAGES_PER_SB = PAGES_PER_BLOCK * DIES * PLANES;
  localparam int unsigned MAP_SB_FIRST = SUPERBLOCKS - 4;  // superblocks for map-page locations
  localparam version_t MODEL_VERSION = version_t'(48'h0123_4567_89AB);  // counter seen by mm_gtd
  localparam int unsigned DATA_SBS = 8;  // superblocks used for data-slot deltas
  localparam int unsigned FREE_CRITICAL = 6;
  localparam logic [MM_DRAM_ADDR_W-1:0] DIR_BASE = 40'h01_0000_0000;
  localparam logic [MM_DRAM_ADDR_W-1:0] BLK_BASE = 40'h02_0000_0000;
  localparam logic [MM_DRAM_ADDR_W-1:0] BAD_TABLE_BASE = 40'h03_0000_0000;
  localparam int unsigned MISS_IDS = 32;
  localparam longint unsigned WATCHDOG = 3_000_000;

  // CLOCK, RESET, WATCHDOG
  // Only the harness named by +geometry runs a clock.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  bit active = 0;

  initial begin
    wait (active);
    forever #1 clk = !clk;
  end

  // Cycle limit, lowered per test with +watchdog
  longint unsigned watchdog_cycles = WATCHDOG;

  initial void'($value$plusargs("watchdog=%d", watchdog_cycles));

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  `define CHECK(cond, message) \
    if (!(cond)) begin \
      errors++; \
      $error message; \
    end

  // DUT SIGNALS
  cfg_t cfg;
  logic mshr_gtd_lookup_valid;
  logic mshr_gtd_lookup_ready;
  gtd_lookup_t mshr_gtd_lookup;
  logic gtd_mshr_loc_valid;
  gtd_loc_t gtd_mshr_loc;
  logic alloc_gtd_update_valid;
  logic alloc_gtd_update_ready;
  map_update_t alloc_gtd_update;
  logic gtd_alloc_update_done_valid;
  logic gtd_mshr_wb_done_valid;
  map_wb_done_t gtd_mshr_wb_done;
  logic gtd_gc_done_valid;
  gc_page_done_t gtd_gc_done;
  logic gc_gtd_lookup_valid;
  logic gc_gtd_lookup_ready;
  gc_gtd_lookup_t gc_gtd_lookup;
  logic gc_gtd_lost_valid;
  logic gc_gtd_lost_ready;
  gc_map_lost_t gc_gtd_lost;
  logic gtd_gc_loc_valid;
  gtd_gc_loc_t gtd_gc_loc;
  epoch_t blk_epoch;
  epoch_t model_blk_epoch;  // epoch shown to mm_gtd by its own model
  epoch_event_t gtd_blk_epoch_inc;
  logic gtd_blk_delta_valid;
  blk_delta_t gtd_blk_delta;
  logic blk_gtd_delta_afull;
  logic csr_gtd_format;
  logic gtd_csr_format_done;
  logic gtd_csr_init_done;
  logic gtd_ckpt_event_valid;
  logic gtd_ckpt_event_ready;
  journal_event_t gtd_ckpt_event;
  logic ckpt_gtd_event_ack;
  logic ckpt_gtd_fence;
  logic gtd_ckpt_fenced;
  logic xlt_blk_delta_valid;
  blk_delta_t xlt_blk_delta;
  logic blk_xlt_delta_afull;
  logic alloc_blk_take_valid;
  logic alloc_blk_take_ready;
  stream_e alloc_blk_take;
  logic blk_alloc_grant_valid;
  sb_grant_t blk_alloc_grant;
  logic alloc_blk_close_valid;
  sb_t alloc_blk_close;
  logic sched_blk_pblock_req_valid;
  logic sched_blk_pblock_req_ready;
  pblock_req_t sched_blk_pblock_req;
  logic blk_sched_pblock_rsp_valid;
  pblock_rsp_t blk_sched_pblock_rsp;
  logic [MM_SB_W:0] blk_sched_free_count;
  dram_addr_t csr_blk_bad_table_base;
  bad_count_t csr_blk_bad_table_count;
  logic csr_blk_format;
  logic blk_csr_format_done;
  logic rebuild_blk_load;
  logic blk_rebuild_load_done;
  logic blk_rebuild_sb_read_valid;
  sb_t blk_rebuild_sb_read;
  rebuild_sb_t rebuild_blk_sb_state;
  logic rebuild_blk_sb_erased;
  irq_event_t blk_csr_irq;
  logic blk_csr_init_done;
  blk_gc_status_t blk_gc_status;
  logic gc_blk_victim_req_valid;
  logic gc_blk_victim_req_ready;
  victim_kind_e gc_blk_victim_req;
  logic blk_gc_victim_valid;
  gc_victim_t blk_gc_victim;
  logic blk_gc_zero_valid;
  sb_t blk_gc_zero;
  logic gc_blk_clear_valid;
  logic gc_blk_clear_ready;
  sb_t gc_blk_clear;
  logic gc_blk_fence_valid;
  logic gc_blk_fence_ready;
  sb_t gc_blk_fence;
  logic blk_gc_fence_done_valid;
  sb_t blk_gc_fence_done;
  logic gc_blk_erased_valid;
  logic gc_blk_erased_ready;
  gc_erased_t gc_blk_erased;
  epoch_event_t model_xlt_epoch_inc;
  logic alloc_fail_prog_valid;
  fail_prog_t alloc_fail_prog;
  logic fail_alloc_answer_valid;
  fail_answer_t fail_alloc_answer;
  logic gc_fail_erase_valid;
  fail_erase_t gc_fail_erase;
  logic fail_blk_remap_valid;
  logic fail_blk_remap_ready;
  fail_remap_t fail_blk_remap;
  logic blk_fail_remap_entry_valid;
  logic fail_blk_remap_write;
  logic blk_fail_remap_done_valid;
  remap_result_e blk_fail_remap_done;
  blk_map_t blk_fail_remap_map;
  logic fail_blk_retire_valid;
  sb_t fail_blk_retire;
  logic fail_blk_summary_valid;
  sb_t fail_blk_summary;
  logic fail_blk_busy;
  logic blk_fail_format_start;
  logic blk_fail_factory_valid;
  blk_spare_t blk_fail_factory;
  logic blk_fail_retired_valid;
  sb_t blk_fail_retired;
  logic fail_blk_retired_ack;
  logic fail_ckpt_event_valid;
  logic fail_ckpt_event_ready;
  logic ckpt_fail_event_ack;
  journal_event_t fail_ckpt_event;
  fail_stat_t fail_csr_stat;
  logic fail_csr_irq;
  int unsigned spare_limit = 13'h1FFF;
  bit format_keep = 0;
  epoch_event_t model_gtd_epoch_inc;
  epoch_event_t [1:0] model_cmd_epoch_dec;
  epoch_event_t [1:0] model_mshr_epoch_dec;

  logic gtd_dram_ar_valid;
  logic gtd_dram_ar_ready;
  logic dram_gtd_r_valid;
  logic gtd_dram_aw_valid;
  logic gtd_dram_aw_ready;
  logic gtd_dram_w_valid;
  logic gtd_dram_w_ready;
  logic dram_gtd_b_valid;
  dram_a_t gtd_dram_ar;
  dram_a_t gtd_dram_aw;
  dram_r_t dram_gtd_r;
  dram_w_t gtd_dram_w;
  dram_b_t dram_gtd_b;
  logic blk_dram_ar_valid;
  logic blk_dram_ar_ready;
  logic dram_blk_r_valid;
  logic blk_dram_aw_valid;
  logic blk_dram_aw_ready;
  logic blk_dram_w_valid;
  logic blk_dram_w_ready;
  logic dram_blk_b_valid;
  dram_a_t blk_dram_ar;
  dram_a_t blk_dram_aw;
  dram_r_t dram_blk_r;
  dram_w_t blk_dram_w;
  dram_b_t dram_blk_b;

  int unsigned stall_percent = 20;
  int unsigned latency_min = 2;
  int unsigned latency_max = 80;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.dir_base = DIR_BASE;
    cfg.blk_base = BLK_BASE;
    cfg.free_critical = (MM_SB_W + 1)'(FREE_CRITICAL);
    cfg.spare_limit = MM_PBLOCK_W'(spare_limit);
    cfg.format_keep = format_keep;
  end

  // UNITS
  mm_gtd #(
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_gtd (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg                        (cfg),
      .mshr_gtd_lookup_valid      (mshr_gtd_lookup_valid),
      .mshr_gtd_lookup_ready      (mshr_gtd_lookup_ready),
      .mshr_gtd_lookup            (mshr_gtd_lookup),
      .gtd_mshr_loc_valid         (gtd_mshr_loc_valid),
      .gtd_mshr_loc               (gtd_mshr_loc),
      .alloc_gtd_update_valid     (alloc_gtd_update_valid),
      .alloc_gtd_update_ready     (alloc_gtd_update_ready),
      .alloc_gtd_update           (alloc_gtd_update),
      .gtd_alloc_update_done_valid(gtd_alloc_update_done_valid),
      .gtd_mshr_wb_done_valid     (gtd_mshr_wb_done_valid),
      .gtd_mshr_wb_done           (gtd_mshr_wb_done),
      .gtd_gc_done_valid          (gtd_gc_done_valid),
      .gtd_gc_done                (gtd_gc_done),
      .gc_gtd_lookup_valid        (gc_gtd_lookup_valid),
      .gc_gtd_lookup_ready        (gc_gtd_lookup_ready),
      .gc_gtd_lookup              (gc_gtd_lookup),
      .gtd_gc_loc_valid           (gtd_gc_loc_valid),
      .gtd_gc_loc                 (gtd_gc_loc),
      .gc_gtd_lost_valid          (gc_gtd_lost_valid),
      .gc_gtd_lost_ready          (gc_gtd_lost_ready),
      .gc_gtd_lost                (gc_gtd_lost),
      .blk_epoch                  (model_blk_epoch),
      .gtd_blk_epoch_inc          (gtd_blk_epoch_inc),
      .gtd_blk_delta_valid        (gtd_blk_delta_valid),
      .gtd_blk_delta              (gtd_blk_delta),
      .blk_gtd_delta_afull        (blk_gtd_delta_afull),
      .csr_gtd_format             (csr_gtd_format),
      .gtd_csr_format_done        (gtd_csr_format_done),
      .rebuild_gtd_format         (1'b0),
      .gtd_rebuild_format_done    (),
      .gtd_dram_ar_valid          (gtd_dram_ar_valid),
      .gtd_dram_ar_ready          (gtd_dram_ar_ready),
      .gtd_dram_ar                (gtd_dram_ar),
      .dram_gtd_r_valid           (dram_gtd_r_valid),
      .dram_gtd_r                 (dram_gtd_r),
      .gtd_dram_aw_valid          (gtd_dram_aw_valid),
      .gtd_dram_aw_ready          (gtd_dram_aw_ready),
      .gtd_dram_aw                (gtd_dram_aw),
      .gtd_dram_w_valid           (gtd_dram_w_valid),
      .gtd_dram_w_ready           (gtd_dram_w_ready),
      .gtd_dram_w                 (gtd_dram_w),
      .dram_gtd_b_valid           (dram_gtd_b_valid),
      .dram_gtd_b                 (dram_gtd_b),
      .gtd_csr_init_done          (gtd_csr_init_done),
      .gtd_ckpt_event_valid       (gtd_ckpt_event_valid),
      .gtd_ckpt_event_ready       (gtd_ckpt_event_ready),
      .gtd_ckpt_event             (gtd_ckpt_event),
      .ckpt_gtd_event_ack         (ckpt_gtd_event_ack),
      .ckpt_gtd_fence             (ckpt_gtd_fence),
      .gtd_ckpt_fenced            (gtd_ckpt_fenced),
      .xlt_gtd_version            (MODEL_VERSION)
  );

  mm_blk #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .REBUILD_FLOOR  (REBUILD_FLOOR)
  ) u_blk (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .xlt_blk_delta_valid       (xlt_blk_delta_valid),
      .xlt_blk_delta             (xlt_blk_delta),
      .blk_xlt_delta_afull       (blk_xlt_delta_afull),
      .gtd_blk_delta_valid       (gtd_blk_delta_valid),
      .gtd_blk_delta             (gtd_blk_delta),
      .blk_gtd_delta_afull       (blk_gtd_delta_afull),
      .alloc_blk_take_valid      (alloc_blk_take_valid),
      .alloc_blk_take_ready      (alloc_blk_take_ready),
      .alloc_blk_take            (alloc_blk_take),
      .blk_alloc_grant_valid     (blk_alloc_grant_valid),
      .blk_alloc_grant           (blk_alloc_grant),
      .alloc_blk_close_valid     (alloc_blk_close_valid),
      .alloc_blk_close           (alloc_blk_close),
      .ckpt_blk_take_valid       (1'b0),
      .ckpt_blk_take_ready       (),
      .blk_ckpt_grant_valid      (),
      .blk_ckpt_grant            (),
      .ckpt_blk_release_valid    (1'b0),
      .ckpt_blk_release_ready    (),
      .ckpt_blk_release          ('0),
      .sched_blk_pblock_req_valid(sched_blk_pblock_req_valid),
      .sched_blk_pblock_req_ready(sched_blk_pblock_req_ready),
      .sched_blk_pblock_req      (sched_blk_pblock_req),
      .blk_sched_pblock_rsp_valid(blk_sched_pblock_rsp_valid),
      .blk_sched_pblock_rsp      (blk_sched_pblock_rsp),
      .blk_sched_free_count      (blk_sched_free_count),
      .csr_blk_bad_table_base    (csr_blk_bad_table_base),
      .csr_blk_bad_table_count   (csr_blk_bad_table_count),
      .csr_blk_format            (csr_blk_format),
      .csr_blk_format_busy       (1'b0),
      .blk_csr_format_done       (blk_csr_format_done),
      .rebuild_blk_format        (1'b0),
      .blk_rebuild_format_done   (),
      .rebuild_blk_load          (rebuild_blk_load),
      .rebuild_blk_busy          (1'b0),
      .blk_rebuild_load_done     (blk_rebuild_load_done),
      .blk_rebuild_sb_read_valid (blk_rebuild_sb_read_valid),
      .blk_rebuild_sb_read       (blk_rebuild_sb_read),
      .rebuild_blk_sb_state      (rebuild_blk_sb_state),
      .rebuild_blk_sb_erased     (rebuild_blk_sb_erased),
      .blk_dram_ar_valid         (blk_dram_ar_valid),
      .blk_dram_ar_ready         (blk_dram_ar_ready),
      .blk_dram_ar               (blk_dram_ar),
      .dram_blk_r_valid          (dram_blk_r_valid),
      .dram_blk_r                (dram_blk_r),
      .blk_dram_aw_valid         (blk_dram_aw_valid),
      .blk_dram_aw_ready         (blk_dram_aw_ready),
      .blk_dram_aw               (blk_dram_aw),
      .blk_dram_w_valid          (blk_dram_w_valid),
      .blk_dram_w_ready          (blk_dram_w_ready),
      .blk_dram_w                (blk_dram_w),
      .dram_blk_b_valid          (dram_blk_b_valid),
      .dram_blk_b                (dram_blk_b),
      .blk_csr_irq               (blk_csr_irq),
      .blk_csr_init_done         (blk_csr_init_done),
      .blk_gc_status             (blk_gc_status),
      .gc_blk_victim_req_valid   (gc_blk_victim_req_valid),
      .gc_blk_victim_req_ready   (gc_blk_victim_req_ready),
      .gc_blk_victim_req         (gc_blk_victim_req),
      .blk_gc_victim_valid       (blk_gc_victim_valid),
      .blk_gc_victim             (blk_gc_victim),
      .blk_gc_zero_valid         (blk_gc_zero_valid),
      .blk_gc_zero               (blk_gc_zero),
      .blk_ckpt_settled          (),
      .blk_gc_release_valid      (),
      .gc_blk_release_ready      (1'b0),
      .blk_gc_release            (),
      .gc_blk_clear_valid        (gc_blk_clear_valid),
      .gc_blk_clear_ready        (gc_blk_clear_ready),
      .gc_blk_clear              (gc_blk_clear),
      .gc_blk_fence_valid        (gc_blk_fence_valid),
      .gc_blk_fence_ready        (gc_blk_fence_ready),
      .gc_blk_fence              (gc_blk_fence),
      .blk_gc_fence_done_valid   (blk_gc_fence_done_valid),
      .blk_gc_fence_done         (blk_gc_fence_done),
      .gc_blk_erased_valid       (gc_blk_erased_valid),
      .gc_blk_erased_ready       (gc_blk_erased_ready),
      .gc_blk_erased             (gc_blk_erased),
      .fail_blk_busy             (fail_blk_busy),
      .fail_blk_remap_valid      (fail_blk_remap_valid),
      .fail_blk_remap_ready      (fail_blk_remap_ready),
      .fail_blk_remap            (fail_blk_remap),
      .blk_fail_remap_entry_valid(blk_fail_remap_entry_valid),
      .fail_blk_remap_write      (fail_blk_remap_write),
      .blk_fail_remap_done_valid (blk_fail_remap_done_valid),
      .blk_fail_remap_done       (blk_fail_remap_done),
      .blk_fail_remap_map        (blk_fail_remap_map),
      .fail_blk_retire_valid     (fail_blk_retire_valid),
      .fail_blk_retire           (fail_blk_retire),
      .fail_blk_summary_valid    (fail_blk_summary_valid),
      .fail_blk_summary          (fail_blk_summary),
      .blk_fail_format_start     (blk_fail_format_start),
      .blk_fail_factory_valid    (blk_fail_factory_valid),
      .blk_fail_factory          (blk_fail_factory),
      .blk_fail_retired_valid    (blk_fail_retired_valid),
      .blk_fail_retired          (blk_fail_retired),
      .fail_blk_retired_ack      (fail_blk_retired_ack),
      .blk_epoch                 (blk_epoch),
      .xlt_blk_epoch_inc         (model_xlt_epoch_inc),
      .gtd_blk_epoch_inc         (model_gtd_epoch_inc),
      .cmd_blk_epoch_dec         (model_cmd_epoch_dec),
      .mshr_blk_epoch_dec        (model_mshr_epoch_dec)
  );

  mm_fail #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_fail (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .alloc_fail_prog_valid    (alloc_fail_prog_valid),
      .alloc_fail_prog          (alloc_fail_prog),
      .fail_alloc_answer_valid  (fail_alloc_answer_valid),
      .fail_alloc_answer        (fail_alloc_answer),
      .gc_fail_erase_valid      (gc_fail_erase_valid),
      .gc_fail_erase            (gc_fail_erase),
      .fail_blk_remap_valid     (fail_blk_remap_valid),
      .fail_blk_remap_ready     (fail_blk_remap_ready),
      .fail_blk_remap           (fail_blk_remap),
      .blk_fail_remap_entry_valid(blk_fail_remap_entry_valid),
      .fail_blk_remap_write     (fail_blk_remap_write),
      .blk_fail_remap_done_valid(blk_fail_remap_done_valid),
      .blk_fail_remap_done      (blk_fail_remap_done),
      .blk_fail_remap_map       (blk_fail_remap_map),
      .fail_blk_retire_valid    (fail_blk_retire_valid),
      .fail_blk_retire          (fail_blk_retire),
      .fail_blk_summary_valid   (fail_blk_summary_valid),
      .fail_blk_summary         (fail_blk_summary),
      .fail_blk_busy            (fail_blk_busy),
      .blk_fail_format_start    (blk_fail_format_start),
      .blk_fail_factory_valid   (blk_fail_factory_valid),
      .blk_fail_factory         (blk_fail_factory),
      .blk_fail_retired_valid   (blk_fail_retired_valid),
      .blk_fail_retired         (blk_fail_retired),
      .fail_blk_retired_ack     (fail_blk_retired_ack),
      .fail_ckpt_event_valid    (fail_ckpt_event_valid),
      .fail_ckpt_event_ready    (fail_ckpt_event_ready),
      .fail_ckpt_event          (fail_ckpt_event),
      .ckpt_fail_event_ack      (ckpt_fail_event_ack),
      .fail_csr_stat            (fail_csr_stat),
      .fail_csr_irq             (fail_csr_irq)
  );

  tb_gtd_blk_dram u_gtd_dram (
      .clk          (clk),
      .rst_n        (rst_n),
      .stall_percent(stall_percent),
      .latency_min  (latency_min),
      .latency_max  (latency_max),
      .ar_valid     (gtd_dram_ar_valid),
      .ar_ready     (gtd_dram_ar_ready),
      .ar           (gtd_dram_ar),
      .r_valid      (dram_gtd_r_valid),
      .r            (dram_gtd_r),
      .aw_valid     (gtd_dram_aw_valid),
      .aw_ready     (gtd_dram_aw_ready),
      .aw           (gtd_dram_aw),
      .w_valid      (gtd_dram_w_valid),
      .w_ready      (gtd_dram_w_ready),
      .w            (gtd_dram_w),
      .b_valid      (dram_gtd_b_valid),
      .b            (dram_gtd_b)
  );

  // The arbiter of the top level holds mm_blk to its read budget
  tb_gtd_blk_dram #(
      .READ_LIMIT(MM_READS_BLK)
  ) u_blk_dram (
      .clk          (clk),
      .rst_n        (rst_n),
      .stall_percent(stall_percent),
      .latency_min  (latency_min),
      .latency_max  (latency_max),
      .ar_valid     (blk_dram_ar_valid),
      .ar_ready     (blk_dram_ar_ready),
      .ar           (blk_dram_ar),
      .r_valid      (dram_blk_r_valid),
      .r            (dram_blk_r),
      .aw_valid     (blk_dram_aw_valid),
      .aw_ready     (blk_dram_aw_ready),
      .aw           (blk_dram_aw),
      .w_valid      (blk_dram_w_valid),
      .w_ready      (blk_dram_w_ready),
      .w            (blk_dram_w),
      .b_valid      (dram_blk_b_valid),
      .b            (dram_blk_b)
  );

  // REFERENCE MODEL
  // Directory: map page -> location, written when an update is accepted
  int unsigned dir_model[int unsigned];
  bit update_busy[int unsigned];
  map_wb_done_t update_expect[int unsigned];  // by map page
  blk_delta_t gtd_delta_expect[int unsigned];  // by new location
  bit miss_busy[MISS_IDS];
  int unsigned miss_mpn[MISS_IDS];
  int unsigned miss_expect[MISS_IDS];
  int unsigned map_location_next;
  int unsigned lookups_done;
  int unsigned updates_done;
  int unsigned touched_mpns[$];

  // Block state: valid counts per superblock and per block
  int sb_count[SUPERBLOCKS];
  int blk_count[BLOCKS];
  int unsigned live_slots[$];
  int unsigned deltas_sent;

  // Pool: free superblocks outside the reserves
  int pool_model;
  bit gc_reserve_model;
  bit map_reserve_model;
  bit granted[SUPERBLOCKS];
  bit closed[SUPERBLOCKS];
  int grants_seen;
  sb_grant_t grant_log[$];
  int irq_pool_empty;
  bit take_busy;

  // Hazard counters, so that a test shows it reached the cases it is meant to reach
  int unsigned racing_lookups;  // lookups accepted while an update of the page was in flight
  int unsigned parked;  // directory requests parked behind a line fetch or earlier waiters
  int unsigned install_forwards;  // line installs forwarded to the request behind them
  int unsigned line_merges;  // block-table deltas merged into a line in flight
  int unsigned count_forwards;  // superblock count updates forwarded back to back

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_gtd.park_s2) parked++;
      if (u_gtd.install_valid && u_gtd.valid_s1 && u_gtd.u_cache.install_index == u_gtd.index_s1) begin
        install_forwards++;
      end
      if (u_blk.u_delta.op_pop && u_blk.u_delta.head_hit) line_merges++;
      if (u_blk.u_count.valid_s2 && u_blk.u_count.valid_s1 &&
          u_blk.u_count.op_s2.sb == u_blk.u_count.op_s1.sb) begin
        count_forwards++;
      end
    end
  end

  // Physical blocks
  bit remapped[BLOCKS];
  logic [12:0] remap_physical[BLOCKS];
  logic [12:0] remap_spare[BLOCKS];
  logic [7:0] remap_switch[BLOCKS];
  pblock_req_t pblock_expect[int unsigned];
  int unsigned pblock_tag_next;
  int unsigned pblocks_done;
  int unsigned lookups_before_init;
  int unsigned pblocks_remapped_done;

  function automatic int unsigned ppa_make(int unsigned sb, int unsigned page, int unsigned die,
                                           int unsigned plane, int unsigned slot);
    return (((sb * PAGES_PER_BLOCK + page) * DIES + die) * PLANES + plane) * 4 + slot;
  endfunction

  function automatic int unsigned ppa_block(longint unsigned ppa);
    int unsigned plane = (ppa >> 2) % PLANES;
    int unsigned die = (ppa >> (2 + PLANE_W)) % DIES;
    int unsigned sb = ppa >> (2 + PLANE_W + DIE_W + PAGE_W);
    return (sb * DIES + die) * PLANES + plane;
  endfunction

  // The stimulus itself must keep every count in range, or the unit's range checks mean nothing
  function automatic void apply_delta(blk_delta_t delta);
    int unsigned inc_block = ppa_block(delta.inc_ppa);
    int unsigned dec_block = ppa_block(delta.dec_ppa);
    if (delta.inc_valid) begin
      sb_count[inc_block/(DIES*PLANES)] += int'(delta.count);
      blk_count[inc_block] += int'(delta.count);
      `CHECK(blk_count[inc_block] <= int'(BLOCK_SLOTS), ("stimulus overfills block %0d", inc_block))
    end
    if (delta.dec_valid) begin
      sb_count[dec_block/(DIES*PLANES)] -= int'(delta.count);
      blk_count[dec_block] -= int'(delta.count);
      `CHECK(blk_count[dec_block] >= 0, ("stimulus empties block %0d below zero", dec_block))
    end
  endfunction

  function automatic void model_reset();
    dir_model.delete();
    update_busy.delete();
    update_expect.delete();
    gtd_delta_expect.delete();
    touched_mpns.delete();
    live_slots.delete();
    pblock_expect.delete();
    grant_log.delete();
    for (int i = 0; i < MISS_IDS; i++) miss_busy[i] = 0;
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      sb_count[s] = 0;
      granted[s]  = 0;
      closed[s]   = 0;
    end
    for (int b = 0; b < BLOCKS; b++) begin
      blk_count[b] = 0;
      remapped[b]  = 0;
    end
    map_location_next = 0;
    gc_model_reset();
    fail_model_reset();
    journal_model_reset();
    blk_gc_model_reset();
    pool_model = SUPERBLOCKS - 2;
    gc_reserve_model = 1;
    map_reserve_model = 1;
  endfunction

  function automatic int unsigned next_map_location();
    int unsigned index = map_location_next++;
    int unsigned rest = index % PLANE_PAGES_PER_SB;
    return ppa_make(
        MAP_SB_FIRST + index / PLANE_PAGES_PER_SB,
        rest / (DIES * PLANES),
        (rest / PLANES) % DIES,
        rest % PLANES,
        0
    );
  endfunction

  // Map pages drawn from a few lines, from lines that collide in the directory cache, and at
  // random over the whole directory
  function automatic int unsigned random_mpn();
    int unsigned pick = $urandom_range(99);
    if (pick < 40) return $urandom_range(31);
    if (pick < 75) return ($urandom_range(7) * 256 * 8 + $urandom_range(15)) % MAP_PAGES;
    if (pick < 80) return MAP_PAGES - 1 - $urandom_range(3);
    return $urandom_range(MAP_PAGES - 1);
  endfunction

  // DRIVERS
  bit lookup_enable = 0;
  bit update_enable = 0;
  bit xlt_enable = 0;
  bit pblock_enable = 0;
  int unsigned lookup_rate = 50;
  int unsigned update_rate = 20;
  int unsigned xlt_rate = 60;
  int unsigned pblock_rate = 60;
  int unsigned same_block_percent = 30;

  // Directed requests queued by the main sequence
  int unsigned lookup_queue[$];
  int unsigned update_queue[$];
  blk_delta_t xlt_queue[$];
  stream_e take_queue[$];
  int unsigned close_queue[$];
  blk_remap_t remap_queue[$];
  blk_remap_t bad_table[$];  // factory bad-block table, written to DRAM before each format

  assign csr_blk_bad_table_base = BAD_TABLE_BASE;

  // Bits 31:22 of a table entry are ignored, so they are filled at random
  function automatic void write_bad_table();
    foreach (bad_table[i]) begin
      longint unsigned line = (BAD_TABLE_BASE >> 5) + i / 8;
      logic [255:0] data = u_blk_dram.read_line(line);
      data[(i%8)*32+:32] = {10'($urandom), 22'(bad_table[i])};
      u_blk_dram.memory[line] = data;
    end
    csr_blk_bad_table_count = bad_count_t'(bad_table.size());
  endfunction

  // A run-time remap sets its bitmap bit through the back door, because only a format and the
  // fail path set bits in the design
  function automatic void bitmap_set(blk_remap_t remap);
    int unsigned groups = SUPERBLOCKS * DIES;
    int unsigned word_groups = (groups < 256 / PLANES) ? groups : 256 / PLANES;
    int unsigned group = int'(remap.sb) * DIES + int'(remap.die);
    u_blk.u_pblock.u_bitmap_ram.g_array.memory_q[group/word_groups][(group%word_groups)*PLANES+
        int'(remap.plane)] = 1'b1;
  endfunction
  pblock_req_t pblock_queue[$];

  function automatic blk_delta_t random_xlt_delta();
    blk_delta_t  delta;
    int unsigned kind;
    delta = '0;
    delta.count = 3'd1;
    kind = $urandom_range(2);
    if (kind != 1 || live_slots.size() == 0) begin
      for (int attempt = 0; attempt < 8; attempt++) begin
        int unsigned sb = ($urandom_range(
            99
        ) < same_block_percent) ? 0 : $urandom_range(
            DATA_SBS - 1
        );
        int unsigned die = ($urandom_range(99) < same_block_percent) ? 0 : $urandom_range(DIES - 1);
        int unsigned plane = $urandom_range(PLANES - 1);
        int unsigned ppa = ppa_make(
            sb, $urandom_range(PAGES_PER_BLOCK - 1), die, plane, $urandom_range(3)
        );
        if (blk_count[ppa_block(ppa)] < int'(BLOCK_SLOTS)) begin
          delta.inc_valid = 1'b1;
          delta.inc_ppa   = ppa_t'(ppa);
          break;
        end
      end
    end
    if (kind != 0 && live_slots.size() != 0) begin
      int unsigned index = $urandom_range(live_slots.size() - 1);
      delta.dec_valid = 1'b1;
      delta.dec_ppa   = ppa_t'(live_slots[index]);
      live_slots.delete(index);
    end
    if (delta.inc_valid) begin
      live_slots.push_back(int'(delta.inc_ppa));
    end
    return delta;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_gtd_lookup_valid <= 1'b0;
      alloc_gtd_update_valid <= 1'b0;
      xlt_blk_delta_valid <= 1'b0;
      alloc_blk_take_valid <= 1'b0;
      alloc_blk_close_valid <= 1'b0;
      sched_blk_pblock_req_valid <= 1'b0;
    end else begin
      // RESPONSES
      if (gtd_mshr_loc_valid) begin
        automatic int unsigned id = int'(gtd_mshr_loc.miss);
        `CHECK(id < MISS_IDS && miss_busy[id], ("lookup response for idle miss id %0d", id))
        if (id < MISS_IDS && miss_busy[id]) begin
          `CHECK(
              int'(gtd_mshr_loc.ppa) == miss_expect[id],
              ("lookup of map page %0d returned %h, expected %h", miss_mpn[id], gtd_mshr_loc.ppa, miss_expect[id]))
          `CHECK(
              gtd_mshr_loc.epoch == blk_epoch_last,
              ("lookup epoch %0d, %0d was current when it was served", gtd_mshr_loc.epoch, blk_epoch_last))
          miss_busy[id] = 0;
          lookups_done++;
        end
      end

      if (gtd_mshr_wb_done_valid) begin
        automatic int unsigned mpn = int'(gtd_mshr_wb_done.mpn);
        `CHECK(update_busy.exists(mpn), ("write-back done for map page %0d with no update", mpn))
        if (update_busy.exists(mpn)) begin
          automatic logic [255:0] stored = u_gtd_dram.read_line((DIR_BASE >> 5) + mpn / 8);
          `CHECK(gtd_mshr_wb_done == update_expect[mpn], ("write-back done payload mismatch"))
          `CHECK(!alone_in_flight(mpn) || stored[(mpn%8)*32+:MM_PPA_W] == gtd_mshr_wb_done.ppa,
                 ("write-back of map page %0d answered before its entry reached DRAM", mpn))
          update_finished[update_order_of_mpn[mpn]] = cycle;
          note_answered(mpn);
          update_busy.delete(mpn);
          updates_done++;
        end
      end

      // A lost-page swap increments nothing, so its delta is found by the location it left
      if (gtd_blk_delta_valid && !gtd_blk_delta.inc_valid) begin
        automatic int unsigned key = int'(gtd_blk_delta.dec_ppa);
        `CHECK(lost_delta_expect.exists(key), ("unexpected lost-page delta for %h", key))
        if (lost_delta_expect.exists(key)) begin
          `CHECK(gtd_blk_delta == lost_delta_expect[key],
                 ("lost-page delta %p, expected %p", gtd_blk_delta, lost_delta_expect[key]))
          lost_delta_expect.delete(key);
        end
        apply_delta(gtd_blk_delta);
      end else if (gtd_blk_delta_valid) begin
        automatic int unsigned key = int'(gtd_blk_delta.inc_ppa);
        `CHECK(gtd_delta_expect.exists(key), ("unexpected directory delta for %h", key))
        if (gtd_delta_expect.exists(key)) begin
          `CHECK(gtd_blk_delta == gtd_delta_expect[key],
                 ("directory delta %p, expected %p", gtd_blk_delta, gtd_delta_expect[key]))
          gtd_delta_expect.delete(key);
        end
        apply_delta(gtd_blk_delta);
      end

      if (blk_alloc_grant_valid) begin
        automatic int unsigned sb = int'(blk_alloc_grant.sb);
        `CHECK(sb < SUPERBLOCKS && !granted[sb], ("superblock %0d granted twice", sb))
        granted[sb] = 1;
        grant_log.push_back(blk_alloc_grant);
        grants_seen++;
      end

      if (blk_csr_irq.pool_empty) begin
        irq_pool_empty++;
      end

      if (blk_sched_pblock_rsp_valid) begin
        automatic int unsigned tag = int'(blk_sched_pblock_rsp.tag);
        `CHECK(pblock_expect.exists(tag), ("block lookup response for idle tag %0d", tag))
        if (pblock_expect.exists(tag)) begin
          automatic pblock_req_t request = pblock_expect[tag];
          automatic bit any_remapped = 0;
          for (int p = 0; p < 4; p++) begin
            automatic
            int unsigned
            block = (int'(request.sb) * DIES + int'(request.die)) * PLANES + p;
            int unsigned expected;
            // A plane the operation does not address may be answered either way
            if (p < PLANES && !request.planes[p]) continue;
            if (p >= PLANES) expected = 0;
            else if (!remapped[block]) expected = int'(request.sb);
            else begin
              any_remapped = 1;
              expected = (remap_spare[block] != 13'h1FFF && request.page >= remap_switch[block]) ?
                  int'(remap_spare[block]) : int'(remap_physical[block]);
            end
            `CHECK(int'(blk_sched_pblock_rsp.block[p]) == expected,
                   ("block lookup sb %0d die %0d page %0d plane %0d gave %0d, expected %0d",
                    request.sb, request.die, request.page, p, blk_sched_pblock_rsp.block[p],
                    expected))
          end
          pblock_expect.delete(tag);
          pblocks_done++;
          if (any_remapped) pblocks_remapped_done++;
        end
      end

      // LOOKUPS
      if (mshr_gtd_lookup_valid && mshr_gtd_lookup_ready) begin
        automatic int unsigned id = int'(mshr_gtd_lookup.miss);
        automatic int unsigned mpn = int'(mshr_gtd_lookup.mpn);
        miss_expect[id] = dir_model.exists(mpn) ? dir_model[mpn] : MM_PPA_UNMAPPED;
        if (update_busy.exists(mpn)) racing_lookups++;
        mshr_gtd_lookup_valid <= 1'b0;
      end
      if (!mshr_gtd_lookup_valid || mshr_gtd_lookup_ready) begin
        automatic int unsigned id = MISS_IDS;
        for (int i = 0; i < MISS_IDS; i++) begin
          if (!miss_busy[i]) begin
            id = i;
            break;
          end
        end
        if (id < MISS_IDS && (lookup_queue.size() != 0 || (lookup_enable && $urandom_range(
                99
            ) < lookup_rate))) begin
          automatic
          int unsigned
          mpn = (lookup_queue.size() != 0) ? lookup_queue.pop_front() : random_mpn();
          miss_busy[id] = 1;
          miss_mpn[id]  = mpn;
          mshr_gtd_lookup_valid <= 1'b1;
          mshr_gtd_lookup.miss  <= miss_id_t'(id);
          mshr_gtd_lookup.mpn   <= mpn_t'(mpn);
        end
      end

      // UPDATES
      if (alloc_gtd_update_valid && alloc_gtd_update_ready && alloc_gtd_update.relocate) begin
        accept_relocation(alloc_gtd_update);
        alloc_gtd_update_valid <= 1'b0;
      end else if (alloc_gtd_update_valid && alloc_gtd_update_ready) begin
        automatic int unsigned mpn = int'(alloc_gtd_update.mpn);
        blk_delta_t delta;
        automatic int unsigned old = dir_model.exists(mpn) ? dir_model[mpn] : MM_PPA_UNMAPPED;
        update_order_of_mpn[mpn] = update_accepted;
        update_order.push_back(update_accepted++);
        note_accepted(mpn);
        delta = '0;
        delta.inc_valid = 1'b1;
        delta.inc_ppa = alloc_gtd_update.ppa;
        // Neither the never-written value nor the lost-page marker names a slot
        delta.dec_valid = old != MM_PPA_UNMAPPED && old != MM_PPA_MAP_LOST;
        delta.dec_ppa = ppa_t'(old);
        delta.count = 3'd4;
        gtd_delta_expect[int'(alloc_gtd_update.ppa)] = delta;
        dir_model[mpn] = int'(alloc_gtd_update.ppa);
        expect_dir_record(JR_DIR_DELTA, mpn, int'(alloc_gtd_update.ppa));
        update_expect[mpn] = '{
            mpn: alloc_gtd_update.mpn,
            cslot: alloc_gtd_update.cslot,
            ppa: alloc_gtd_update.ppa
        };
        alloc_gtd_update_valid <= 1'b0;
      end
      if ((!alloc_gtd_update_valid || alloc_gtd_update_ready) && mixed_queue.size() != 0) begin
        automatic map_update_t next = mixed_queue.pop_front();
        if (!next.relocate) begin
          update_busy[int'(next.mpn)] = 1;
          touched_mpns.push_back(int'(next.mpn));
        end
        alloc_gtd_update_valid <= 1'b1;
        alloc_gtd_update <= next;
      end else if (!alloc_gtd_update_valid || alloc_gtd_update_ready) begin
        if (relocate_enable && $urandom_range(99) < relocate_rate && touched_mpns.size() != 0) begin
          automatic int unsigned mpn = touched_mpns[$urandom_range(touched_mpns.size()-1)];
          alloc_gtd_update_valid <= 1'b1;
          alloc_gtd_update <= relocation(mpn, $urandom_range(99) < 70);
        end else if (update_queue.size() != 0 || (update_enable && $urandom_range(
                99
            ) < update_rate)) begin
          automatic int unsigned mpn = (update_queue.size() != 0) ? update_queue[0] : random_mpn();
          if (!update_busy.exists(mpn)) begin
            if (update_queue.size() != 0) void'(update_queue.pop_front());
            update_busy[mpn] = 1;
            touched_mpns.push_back(mpn);
            alloc_gtd_update_valid <= 1'b1;
            alloc_gtd_update       <= '0;
            alloc_gtd_update.mpn   <= mpn_t'(mpn);
            alloc_gtd_update.cslot <= cslot_t'($urandom());
            alloc_gtd_update.ppa   <= ppa_t'(next_map_location());
          end
        end
      end

      // XLT DELTAS
      // Sent only while almost-full is low, as the translation pipeline does
      xlt_blk_delta_valid <= 1'b0;
      if (!blk_xlt_delta_afull && (xlt_queue.size() != 0 || (xlt_enable && $urandom_range(
              99
          ) < xlt_rate))) begin
        automatic
        blk_delta_t
        delta = (xlt_queue.size() != 0) ? xlt_queue.pop_front() : random_xlt_delta();
        xlt_blk_delta_valid <= 1'b1;
        xlt_blk_delta <= delta;
        apply_delta(delta);
        deltas_sent++;
      end

      // TAKES AND CLOSES
      if (alloc_blk_take_valid && alloc_blk_take_ready) begin
        alloc_blk_take_valid <= 1'b0;
      end
      if ((!alloc_blk_take_valid || alloc_blk_take_ready) && take_queue.size() != 0) begin
        alloc_blk_take_valid <= 1'b1;
        alloc_blk_take <= take_queue.pop_front();
      end
      alloc_blk_close_valid <= 1'b0;
      if (close_queue.size() != 0) begin
        alloc_blk_close_valid <= 1'b1;
        alloc_blk_close <= sb_t'(close_queue.pop_front());
      end
      if (remap_queue.size() != 0) begin
        bitmap_set(remap_queue.pop_front());
      end

      // BLOCK LOOKUPS
      if (sched_blk_pblock_req_valid && sched_blk_pblock_req_ready) begin
        pblock_expect[int'(sched_blk_pblock_req.tag)] = sched_blk_pblock_req;
        sched_blk_pblock_req_valid <= 1'b0;
      end
      if ((!sched_blk_pblock_req_valid || sched_blk_pblock_req_ready) &&
          (pblock_queue.size() != 0 || (pblock_enable && $urandom_range(
              99
          ) < pblock_rate))) begin
        pblock_req_t request;
        if (pblock_queue.size() != 0) begin
          request = pblock_queue.pop_front();
        end else begin
          request.sb   = sb_t'($urandom_range(SUPERBLOCKS - 1));
          request.die  = die_t'($urandom_range(DIES - 1));
          request.page = page_t'($urandom_range(PAGES_PER_BLOCK - 1));
        end
        request.tag = op_id_t'(pblock_tag_next++);
        request.from_table = 1'b0;
        sched_blk_pblock_req_valid <= 1'b1;
        sched_blk_pblock_req <= request;
      end
    end
  end

  `include "tb_gtd_blk_journal.svh"
  `include "tb_gtd_blk_gc.svh"
  `include "tb_gtd_blk_fail.svh"
  `include "tb_gtd_blk_load.svh"

  // SEQUENCES
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    csr_gtd_format = 1'b0;
    csr_blk_format = 1'b0;
    rebuild_blk_load = 1'b0;
    lookup_enable = 0;
    update_enable = 0;
    xlt_enable = 0;
    pblock_enable = 0;
    lookup_queue.delete();
    update_queue.delete();
    xlt_queue.delete();
    take_queue.delete();
    close_queue.delete();
    remap_queue.delete();
    pblock_queue.delete();
    bad_table.delete();
    csr_blk_bad_table_count = '0;
    wait_cycles(5);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    longint unsigned start = cycle;
    while (!(gtd_csr_init_done && blk_csr_init_done)) begin
      @(posedge clk);
      if (!blk_csr_init_done) begin
        `CHECK(!sched_blk_pblock_req_ready && !alloc_blk_take_ready,
               ("block unit ready before its sweep finished"))
      end
    end
    $display("init done after %0d cycles", cycle - start);
  endtask

  // Format both units, then check every directory and block-table entry in DRAM
  task automatic format_and_check();
    bit gtd_done = 0;
    bit blk_done = 0;
    int gtd_pulses = 0;
    int blk_pulses = 0;
    longint unsigned start = cycle;
    write_bad_table();
    @(negedge clk);
    csr_gtd_format = 1'b1;
    csr_blk_format = 1'b1;
    @(negedge clk);
    csr_gtd_format = 1'b0;
    csr_blk_format = 1'b0;
    while (!(gtd_done && blk_done)) begin
      @(posedge clk);
      if (gtd_csr_format_done) begin
        gtd_done = 1;
        gtd_pulses++;
        `CHECK(u_gtd_dram.writes_outstanding == 0, ("directory format done before its writes"))
      end
      if (blk_csr_format_done) begin
        blk_done = 1;
        blk_pulses++;
        `CHECK(u_blk_dram.writes_outstanding == 0, ("block format done before its writes"))
      end
    end
    wait_cycles(20);
    `CHECK(gtd_pulses == 1 && !gtd_csr_format_done, ("directory format done pulse"))
    `CHECK(blk_pulses == 1 && !blk_csr_format_done, ("block format done pulse"))
    $display("format done after %0d cycles", cycle - start);

    for (int unsigned line = 0; line < (MAP_PAGES + 7) / 8; line++) begin
      logic [255:0] data = u_gtd_dram.read_line((DIR_BASE >> 5) + line);
      logic [255:0] untouched = u_gtd_dram.background((DIR_BASE >> 5) + line);
      for (int e = 0; e < 8; e++) begin
        int unsigned mpn = line * 8 + e;
        if (mpn < MAP_PAGES) begin
          `CHECK(data[e*32+:32] == 32'h7FFF_FFFF,
                 ("directory entry %0d after format: %h", mpn, data[e*32+:32]))
        end else begin
          `CHECK(data[e*32+:32] == untouched[e*32+:32],
                 ("word past the directory written by format (map page %0d)", mpn))
        end
      end
    end
    check_block_table();
    `CHECK(int'(blk_sched_free_count) == pool_model,
           ("free count %0d after format, expected %0d", blk_sched_free_count, pool_model))
  endtask

  task automatic check_block_table();
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      logic [255:0] data = u_blk_dram.read_line((BLK_BASE >> 5) + block / 4);
      logic [63:0] entry = data[(block%4)*64+:64];
      int unsigned sb = block / (DIES * PLANES);
      if (!remapped[block]) begin
        `CHECK(entry[12:0] == 13'(sb) && entry[25:13] == 13'h1FFF &&
               entry[36:26] == (retired_of(block) ? 11'h400 : 11'h0),
               ("block-table entry %0d fields %h", block, entry))
      end
      `CHECK(int'(entry[52:37]) == sb_erase[sb],
             ("block %0d erase count %0d in DRAM, expected %0d", block, entry[52:37], sb_erase[sb]))
      `CHECK(int'(entry[63:53]) == blk_count[block],
             ("block %0d valid count %0d in DRAM, expected %0d", block, entry[63:53],
              blk_count[block]))
    end
  endtask

  // Wait for every request to finish and the delta path to drain
  task automatic quiesce();
    int unsigned idle = 0;
    lookup_enable = 0;
    update_enable = 0;
    xlt_enable = 0;
    pblock_enable = 0;
    gc_lookup_enable = 0;
    relocate_enable = 0;
    lost_enable = 0;
    while (idle < 50) begin
      bit busy = 0;
      @(posedge clk);
      for (int i = 0; i < MISS_IDS; i++) busy |= miss_busy[i];
      busy |= update_busy.size() != 0 || pblock_expect.size() != 0 || take_queue.size() != 0;
      busy |= lookup_queue.size() != 0 || update_queue.size() != 0 || xlt_queue.size() != 0;
      busy |= pblock_queue.size() != 0 || close_queue.size() != 0 || remap_queue.size() != 0;
      busy |= alloc_blk_take_valid || sched_blk_pblock_req_valid;
      busy |= u_blk.u_delta.xlt_fifo_count != 0 || u_blk.u_delta.gtd_fifo_count != 0;
      busy |= !u_blk.u_delta.quiet || u_blk_dram.writes_outstanding != 0;
      busy |= !u_blk.all_quiet || blk_gc_busy();
      busy |= u_gtd_dram.writes_outstanding != 0;
      busy |= gc_busy() || journal_busy();
      idle = busy ? 0 : idle + 1;
    end
  endtask

  task automatic check_state();
    int unsigned mismatches = 0;
    quiesce();
    foreach (dir_records_expect[key]) begin
      `CHECK(dir_records_expect[key] == 0, ("directory record %s payload %h never sent",
                                             key.kind.name(), key.payload))
    end
    // Directory in DRAM
    foreach (dir_model[mpn]) begin
      logic [255:0] data = u_gtd_dram.read_line((DIR_BASE >> 5) + mpn / 8);
      if (data[(mpn%8)*32+:32] != dir_model[mpn]) mismatches++;
    end
    `CHECK(mismatches == 0, ("%0d directory entries differ in DRAM", mismatches))
    `CHECK(gtd_delta_expect.size() == 0,
           ("%0d directory deltas never sent", gtd_delta_expect.size()))
    // Superblock counts, read from the count RAM
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      int actual = int'(u_blk.u_count.u_count_ram.g_array.memory_q[s][MM_SBCOUNT_W-1:0]);
      `CHECK(actual == sb_count[s],
             ("superblock %0d count %0d, expected %0d", s, actual, sb_count[s]))
    end
    check_block_table();
    // Superblock states of granted superblocks
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      if (granted[s]) begin
        sb_info_t info = u_blk.u_pool.u_info_ram.g_array.memory_q[s];
        `CHECK(info.state == (victim[s] ? SB_VICTIM : closed[s] ? SB_CLOSED : SB_OPEN),
               ("superblock %0d state %s", s, info.state.name()))
      end
    end
    `CHECK(int'(blk_sched_free_count) == pool_model,
           ("free count %0d, expected %0d", blk_sched_free_count, pool_model))
    $display(
        "hazards: %0d racing lookups, %0d parked, %0d install forwards, %0d line merges, %0d count forwards",
        racing_lookups, parked, install_forwards, line_merges, count_forwards);
    $display("state check at cycle %0d: %0d lookups, %0d updates, %0d deltas, %0d block lookups",
             cycle, lookups_done, updates_done, deltas_sent, pblocks_done);
  endtask

  // Takes: grant comes from the reserve for GC and map, refill from the pool
  task automatic take(stream_e stream, bit expect_grant);
    int grants_before = grants_seen;
    take_busy = 1;
    take_queue.push_back(stream);
    for (int i = 0; i < 200 && grants_seen == grants_before; i++) @(posedge clk);
    if (expect_grant) begin
      `CHECK(grants_seen == grants_before + 1, ("no grant for a %s take", stream.name()))
      if (grants_seen == grants_before + 1) begin
        `CHECK(grant_log[$].stream == stream, ("grant for the wrong stream"))
      end
      if (stream == STREAM_GC || stream == STREAM_MAP) begin
        bit reserve = (stream == STREAM_GC) ? gc_reserve_model : map_reserve_model;
        if (!reserve) pool_model--;
        if (pool_model > 0) pool_model--;
        else if (stream == STREAM_GC) gc_reserve_model = 0;
        else map_reserve_model = 0;
      end else begin
        pool_model--;
      end
    end else begin
      `CHECK(grants_seen == grants_before,
             ("a %s take was granted at the critical watermark", stream.name()))
    end
    wait_cycles(4);
    `CHECK(int'(blk_sched_free_count) == pool_model,
           ("free count %0d after a take, expected %0d", blk_sched_free_count, pool_model))
    take_busy = 0;
  endtask

  task automatic directed_directory();
    int unsigned conflict;
    // Unwritten map pages, first and last
    lookup_queue.push_back(0);
    lookup_queue.push_back(MAP_PAGES - 1);
    wait_cycles(300);
    // Update then an immediate lookup of the same page and of its line neighbours
    update_queue.push_back(5);
    lookup_queue.push_back(5);
    lookup_queue.push_back(4);
    lookup_queue.push_back(5);
    wait_cycles(300);
    // Second update of the same page, a miss in flight while the update arrives
    lookup_queue.push_back((2048 + 5) % MAP_PAGES);
    update_queue.push_back((2048 + 5) % MAP_PAGES);
    lookup_queue.push_back((2048 + 5) % MAP_PAGES);
    update_queue.push_back((2048 + 6) % MAP_PAGES);
    lookup_queue.push_back((2048 + 6) % MAP_PAGES);
    wait_cycles(400);
    update_queue.push_back(5);
    lookup_queue.push_back(5);
    wait_cycles(300);
    // Lines that share one cache index, each with an update
    for (int i = 0; i < 12; i++) begin
      conflict = 3 * 8 + i * 256 * 8;
      if (conflict + 1 < MAP_PAGES) begin
        update_queue.push_back(conflict);
        lookup_queue.push_back(conflict);
        lookup_queue.push_back(conflict + 1);
      end
    end
    wait_cycles(1500);
    for (int i = 0; i < 12; i++) begin
      conflict = 3 * 8 + i * 256 * 8;
      if (conflict < MAP_PAGES) lookup_queue.push_back(conflict);
    end
    // Last map page sits in a part-filled line
    update_queue.push_back(MAP_PAGES - 1);
    lookup_queue.push_back(MAP_PAGES - 1);
    wait_cycles(1000);
  endtask

  // A second format must clear the cached directory lines as well as every count
  task automatic reformat_and_check();
    int unsigned pages[$];
    quiesce();
    pages = touched_mpns;
    model_reset();
    format_and_check();
    foreach (pages[i]) lookup_queue.push_back(pages[i]);
    check_state();
    `CHECK(pages.size() != 0, ("no map page was written before the second format"))
  endtask

  task automatic directed_deltas();
    blk_delta_t  delta;
    int unsigned base = ppa_make(2, 3, 1, 2, 0);
    // Back to back on one block, then one superblock over several blocks
    for (int i = 0; i < 40; i++) begin
      delta = '0;
      delta.inc_valid = 1'b1;
      delta.inc_ppa = ppa_t'(base + (i % 4));
      delta.count = 3'd1;
      xlt_queue.push_back(delta);
      live_slots.push_back(base + (i % 4));
    end
    for (int i = 0; i < 30; i++) begin
      delta = '0;
      delta.dec_valid = 1'b1;
      delta.dec_ppa = ppa_t'(base);
      delta.count = 3'd1;
      if (i % 3 == 0) begin
        delta.inc_valid = 1'b1;
        delta.inc_ppa   = ppa_t'(ppa_make(2, 3, 1 + i % 5, i % 4, 1));
      end
      xlt_queue.push_back(delta);
    end
    wait_cycles(200);
    // Directory updates feed the same block unit
    for (int i = 0; i < 20; i++) update_queue.push_back((100 + i) % MAP_PAGES);
    for (int i = 0; i < 20; i++) update_queue.push_back((100 + i) % MAP_PAGES);
    wait_cycles(1000);
  endtask

  task automatic directed_takes();
    // GC and map take their reserves, refilled at once from the pool
    take(STREAM_GC, 1);
    take(STREAM_MAP, 1);
    take(STREAM_HOT, 1);
    take(STREAM_COLD, 1);
    close_queue.push_back(grant_log[2].sb);
    closed[grant_log[2].sb] = 1;
    // Host takes down to the critical watermark
    while (pool_model > int'(FREE_CRITICAL)) take(STREAM_HOT, 1);
    irq_pool_empty = 0;
    take(STREAM_COLD, 0);
    wait_cycles(50);
    `CHECK(irq_pool_empty == 1, ("pool-empty pulses %0d, expected 1", irq_pool_empty))
    // GC and map still draw while the cold take waits
    take(STREAM_GC, 1);
    take(STREAM_MAP, 1);
    wait_cycles(50);
    `CHECK(irq_pool_empty == 1, ("pool-empty pulses %0d while waiting", irq_pool_empty))
    `CHECK(!alloc_blk_take_valid, ("take channel blocked by a waiting host take"))
  endtask

  task automatic directed_remap();
    // Remapped blocks of superblock 5 die 2: one with a spare from page 8, one without a spare
    int unsigned block_a = (5 * DIES + 2) * PLANES + 1 % PLANES;
    int unsigned block_b = (5 * DIES + 2) * PLANES + PLANES - 1;
    int unsigned block_c = (9 * DIES + DIES - 1) * PLANES + 0;
    int unsigned blocks[3] = '{block_a, block_b, block_c};
    remap_physical[block_a] = 13'd700;
    remap_spare[block_a] = 13'd901;
    remap_switch[block_a] = 8'd8;
    remap_physical[block_b] = 13'd702;
    remap_spare[block_b] = 13'h1FFF;
    remap_switch[block_b] = 8'd0;
    remap_physical[block_c] = 13'd9;
    remap_spare[block_c] = 13'd33;
    remap_switch[block_c] = 8'd0;
    foreach (blocks[i]) begin
      int unsigned block = blocks[i];
      longint unsigned line = (BLK_BASE >> 5) + block / 4;
      logic [255:0] data = u_blk_dram.read_line(line);
      data[(block%4)*64+:26]   = {remap_spare[block], remap_physical[block]};
      data[(block%4)*64+26+:8] = remap_switch[block];
      data[(block%4)*64+34+:3] = 3'd1;
      u_blk_dram.memory[line]  = data;
    end
    // Before the bits are set the bitmap says the blocks are their own
    for (int page = 0; page < 16; page += 5) begin
      pblock_queue.push_back('{tag: '0, sb: 5, die: 2, page: page, planes: '1, from_table: 1'b0});
    end
    wait_cycles(100);
    foreach (blocks[i]) begin
      int unsigned block = blocks[i];
      remap_queue.push_back('{sb: sb_t'(block / (DIES * PLANES)),
                            die: die_t'((block / PLANES) % DIES), plane: 2'(block % PLANES)});
    end
    wait_cycles(20);
    foreach (blocks[i]) remapped[blocks[i]] = 1;
    for (int page = 0; page < 16; page++) begin
      pblock_queue.push_back('{tag: '0, sb: 5, die: 2, page: page, planes: '1, from_table: 1'b0});
      pblock_queue.push_back('{tag: '0, sb: 9, die: die_t'(DIES - 1), page: page, planes: '1, from_table: 1'b0});
      pblock_queue.push_back('{tag: '0, sb: 5, die: 3, page: page, planes: '1, from_table: 1'b0});
    end
    wait_cycles(500);
  endtask

  // Factory bad blocks listed before a format: the k-th in-range block of a plane gets spare
  // SUPERBLOCKS + k, and a listing outside the geometry is ignored
  task automatic format_bad_blocks();
    int unsigned rank[int unsigned];  // in-range listings so far, by die and plane
    int unsigned listed[$];
    int unsigned spare_of[int unsigned];
    for (int i = 0; i < 12; i++) begin
      int unsigned block = (i < 3) ? listed.size() * DIES * PLANES :
          ((i == 5) ? listed[1] : $urandom_range(BLOCKS - 1));
      int unsigned plane_key = block % (DIES * PLANES);
      listed.push_back(block);
      bad_table.push_back('{sb: sb_t'(block / (DIES * PLANES)),
                          die: die_t'((block / PLANES) % DIES), plane: 2'(block % PLANES)});
      spare_of[block] = SUPERBLOCKS + (rank.exists(plane_key) ? rank[plane_key] : 0);
      rank[plane_key] = rank.exists(plane_key) ? rank[plane_key] + 1 : 1;
    end
    // A die past the last one is outside the geometry and is ignored
    bad_table.push_back('{sb: sb_t'(1), die: die_t'(DIES), plane: 2'(0)});
    wait_cycles(40);
    foreach (spare_of[block]) begin
      remapped[block] = 1;
      remap_physical[block] = 13'(block / (DIES * PLANES));
      remap_spare[block] = 13'(spare_of[block]);
      remap_switch[block] = 8'd0;
    end
    format_and_check();
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      logic [255:0] data = u_blk_dram.read_line((BLK_BASE >> 5) + block / 4);
      logic [63:0] entry = data[(block%4)*64+:64];
      if (spare_of.exists(block)) begin
        `CHECK(entry[12:0] == remap_physical[block] && entry[25:13] == remap_spare[block] &&
               entry[33:26] == 8'd0 && entry[36:34] == 3'd1,
               ("bad block %0d entry %h, expected spare %0d", block, entry, remap_spare[block]))
      end
    end
    pblock_enable = 1;
    // Whole lookups, then single-plane ones of the bad plane and of its neighbour
    foreach (listed[i]) begin
      for (int page = 0; page < PAGES_PER_BLOCK; page += 7) begin
        pblock_queue.push_back('{tag: '0, sb: sb_t'(listed[i] / (DIES * PLANES)),
                               die: die_t'((listed[i] / PLANES) % DIES), page: page, planes: '1, from_table: 1'b0});
        pblock_queue.push_back('{tag: '0, sb: sb_t'(listed[i] / (DIES * PLANES)),
                               die: die_t'((listed[i] / PLANES) % DIES), page: page,
                               planes: 4'(1) << (listed[i] % PLANES), from_table: 1'b0});
        pblock_queue.push_back('{tag: '0, sb: sb_t'(listed[i] / (DIES * PLANES)),
                               die: die_t'((listed[i] / PLANES) % DIES), page: page,
                               planes: 4'(1) << ((listed[i] + 1) % PLANES), from_table: 1'b0});
      end
    end
    wait_cycles(2000);
    `CHECK(pblocks_remapped_done >= 12, ("only %0d lookups of bad blocks", pblocks_remapped_done))
    // A second format maps the same list onto the same spares
    pblock_enable = 0;
    wait_cycles(100);
    format_and_check();
  endtask

  // Plane 0 of die 1 listed past its last spare number: the entries after the
  // (8,191 - SUPERBLOCKS)-th are passed over, each block ends on the spare of its last mapped
  // entry, and an entry of another plane that follows still gets its first spare
  task automatic format_table_full();
    int unsigned limit = 32'h1FFF - SUPERBLOCKS;
    int unsigned spare_of[int unsigned];
    int unsigned other;
    for (int unsigned i = 0; i < limit + 5; i++) begin
      int unsigned sb = $urandom_range(SUPERBLOCKS - 1);
      bad_table.push_back('{sb: sb_t'(sb), die: die_t'(1), plane: 2'(0)});
      if (i < limit) spare_of[(sb*DIES+1)*PLANES] = SUPERBLOCKS + i;
    end
    other = (2 * DIES + 0) * PLANES + PLANES - 1;
    bad_table.push_back('{sb: sb_t'(2), die: die_t'(0), plane: 2'(PLANES - 1)});
    spare_of[other] = SUPERBLOCKS;
    foreach (spare_of[block]) begin
      remapped[block] = 1;
      remap_physical[block] = 13'(block / (DIES * PLANES));
      remap_spare[block] = 13'(spare_of[block]);
      remap_switch[block] = 8'd0;
    end
    factory_seen = 0;
    format_and_check();
    `CHECK(factory_seen == int'(limit) + 1, ("%0d factory spares counted by mm_fail, expected %0d",
                                             factory_seen, limit + 1))
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      logic [255:0] data = u_blk_dram.read_line((BLK_BASE >> 5) + block / 4);
      logic [63:0] entry = data[(block%4)*64+:64];
      if (spare_of.exists(block)) begin
        `CHECK(entry[12:0] == remap_physical[block] && entry[25:13] == remap_spare[block] &&
               entry[33:26] == 8'd0 && entry[36:34] == 3'd1,
               ("bad block %0d entry %h, expected spare %0d", block, entry, remap_spare[block]))
      end
    end
    pblock_enable = 1;
    foreach (spare_of[block]) begin
      pblock_queue.push_back('{tag: '0, sb: sb_t'(block / (DIES * PLANES)),
                             die: die_t'((block / PLANES) % DIES), page: 3, planes: '1, from_table: 1'b0});
    end
    wait_cycles(2000);
  endtask

  task automatic random_traffic(longint unsigned cycles);
    lookup_enable = 1;
    update_enable = 1;
    xlt_enable = 1;
    pblock_enable = 1;
    for (longint unsigned i = 0; i < cycles; i++) begin
      @(posedge clk);
      if ($urandom_range(999) == 0) begin
        stall_percent = $urandom_range(60);
      end
      if ($urandom_range(1999) == 0 && !take_busy && pool_model > int'(FREE_CRITICAL) + 2) begin
        stream_e stream = stream_e'($urandom_range(3));
        fork
          take(stream, 1);
        join_none
      end
    end
    wait (!take_busy);
  endtask

  // GARBAGE COLLECTION MODEL
  // Bucket of a valid count: shifted so that the slots of a superblock fit in 256 buckets
  localparam int unsigned SB_SLOTS_W = $clog2(SB_SLOTS);
  localparam int unsigned GC_SHIFT = (SB_SLOTS_W > 8) ? SB_SLOTS_W - 8 : 0;
  localparam int unsigned GC_FILL_MAX = 96;  // slots written into a superblock before its close
  localparam int unsigned GC_CLOSED_TARGET = 8;

  bit victim[SUPERBLOCKS];
  stream_e sb_stream[SUPERBLOCKS];
  int sb_erase[SUPERBLOCKS];
  int unsigned sb_live[SUPERBLOCKS][$];
  int unsigned sb_fill_next[SUPERBLOCKS];
  int victim_count_at_pick[SUPERBLOCKS];
  int zero_events[SUPERBLOCKS];
  bit cleared[SUPERBLOCKS];
  bit free_set[SUPERBLOCKS];  // in the pool or a reserve
  int gc_reserve_erase;
  int map_reserve_erase;
  bit gc_reserve_spread;  // the GC reserve was refilled from superblocks of different wear

  gc_victim_t victim_log[$];
  int unsigned victims_seen;
  int unsigned fences_done;
  int unsigned erases_done;
  int unsigned relinks;
  int unsigned concurrent_picks;
  int unsigned zero_by_clear;
  int unsigned most_worn_takes;  // GC takes where the free superblocks differed in wear
  int unsigned lowest_wear_takes;  // host and map takes where they differed

  victim_kind_e victim_queue[$];
  sb_t clear_queue[$];
  sb_t fence_queue[$];
  gc_erased_t erased_queue[$];
  longint unsigned fence_accept_cycle;
  sb_t fence_sb_sent;

  function automatic int unsigned gc_bucket(int count);
    int unsigned shifted = int'(count) >> GC_SHIFT;
    return (shifted > 255) ? 255 : shifted;
  endfunction

  function automatic void blk_gc_model_reset();
    victim_log.delete();
    victim_queue.delete();
    clear_queue.delete();
    fence_queue.delete();
    erased_queue.delete();
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      victim[s] = 0;
      sb_stream[s] = STREAM_HOT;
      sb_erase[s] = 0;
      sb_live[s].delete();
      zero_events[s] = 0;
      cleared[s] = 0;
      free_set[s] = 1;
    end
    gc_reserve_erase  = 0;
    map_reserve_erase = 0;
    gc_reserve_spread = 0;
  endfunction

  function automatic bit blk_gc_busy();
    return victim_queue.size() != 0 || clear_queue.size() != 0 || fence_queue.size() != 0 ||
        erased_queue.size() != 0 || gc_blk_victim_req_valid || gc_blk_clear_valid ||
        gc_blk_fence_valid || gc_blk_erased_valid || !gc_blk_erased_ready;
  endfunction

  // Free superblocks not held by a reserve, as the model sees them: the reserves are counted by
  // erase value only, so one member of each reserved value is left out.
  function automatic void pool_bounds(output int lowest, output int highest);
    int counts[int];
    lowest  = 1 << 30;
    highest = -1;
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      if (free_set[s] && !granted[s]) begin
        if (counts.exists(sb_erase[s])) counts[sb_erase[s]]++;
        else counts[sb_erase[s]] = 1;
      end
    end
    if (gc_reserve_model && counts.exists(gc_reserve_erase)) counts[gc_reserve_erase]--;
    if (map_reserve_model && counts.exists(map_reserve_erase)) counts[map_reserve_erase]--;
    foreach (counts[e]) begin
      if (counts[e] > 0) begin
        if (e < lowest) lowest = e;
        if (e > highest) highest = e;
      end
    end
  endfunction

  // The reserves hide which superblock they hold, so the model keeps only their erase counts
  function automatic void refill_reserves();
    int lowest;
    int highest;
    if (!gc_reserve_model && pool_model > 0) begin
      pool_bounds(lowest, highest);
      gc_reserve_spread = lowest != highest;
      gc_reserve_model  = 1;
      gc_reserve_erase  = highest;
      pool_model--;
    end
    if (!map_reserve_model && pool_model > 0) begin
      pool_bounds(lowest, highest);
      map_reserve_model = 1;
      map_reserve_erase = lowest;
      pool_model--;
    end
  endfunction

  // Take with the wear-leveled choice checked: GC the most worn, the others the least worn
  task automatic gc_take(stream_e stream, output int sb);
    int grants_before = grants_seen;
    int lowest;
    int highest;
    int expected;
    bit from_reserve;
    pool_bounds(lowest, highest);
    from_reserve = (stream == STREAM_GC && gc_reserve_model) ||
        (stream == STREAM_MAP && map_reserve_model);
    if (stream == STREAM_GC) expected = gc_reserve_model ? gc_reserve_erase : highest;
    else if (stream == STREAM_MAP) expected = map_reserve_model ? map_reserve_erase : lowest;
    else expected = lowest;
    take_busy = 1;
    take_queue.push_back(stream);
    for (int i = 0; i < 400 && grants_seen == grants_before; i++) @(posedge clk);
    sb = -1;
    `CHECK(grants_seen == grants_before + 1, ("no grant for a %s take", stream.name()))
    if (grants_seen == grants_before + 1) begin
      sb = int'(grant_log[$].sb);
      `CHECK(grant_log[$].stream == stream, ("grant for the wrong stream"))
      `CHECK(free_set[sb], ("superblock %0d granted while not free", sb))
      `CHECK(
          sb_erase[sb] == expected,
          ("%s take got superblock %0d with erase count %0d, expected %0d", stream.name(), sb, sb_erase[sb], expected))
      if (stream == STREAM_GC && (from_reserve ? gc_reserve_spread : lowest != highest)) begin
        most_worn_takes++;
      end
      if (stream != STREAM_GC && !from_reserve && lowest != highest) lowest_wear_takes++;
      free_set[sb] = 0;
      sb_stream[sb] = stream;
      sb_fill_next[sb] = 0;
      if (stream == STREAM_GC && gc_reserve_model) gc_reserve_model = 0;
      else if (stream == STREAM_MAP && map_reserve_model) map_reserve_model = 0;
      else pool_model--;
      refill_reserves();
    end
    wait_cycles(12);
    `CHECK(int'(blk_sched_free_count) == pool_model,
           ("free count %0d after a take, expected %0d", blk_sched_free_count, pool_model))
    take_busy = 0;
  endtask

  // Slot i of a superblock in PPA order, or plane page i for a map superblock
  function automatic int unsigned fill_ppa(int sb, int unsigned index, bit map);
    return map ? sb * SB_SLOTS + index * 4 : sb * SB_SLOTS + index;
  endfunction

  function automatic void push_inc(int sb);
    blk_delta_t delta = '0;
    bit map = sb_stream[sb] == STREAM_MAP;
    int unsigned ppa = fill_ppa(sb, sb_fill_next[sb]++, map);
    delta.inc_valid = 1'b1;
    delta.inc_ppa = ppa_t'(ppa);
    delta.count = map ? 3'd4 : 3'd1;
    xlt_queue.push_back(delta);
    sb_live[sb].push_back(ppa);
  endfunction

  function automatic void push_dec(int sb);
    blk_delta_t  delta = '0;
    int unsigned index = $urandom_range(sb_live[sb].size() - 1);
    delta.dec_valid = 1'b1;
    delta.dec_ppa = ppa_t'(sb_live[sb][index]);
    delta.count = (sb_stream[sb] == STREAM_MAP) ? 3'd4 : 3'd1;
    sb_live[sb].delete(index);
    xlt_queue.push_back(delta);
  endfunction

  task automatic wait_deltas();
    while (xlt_queue.size() != 0) @(posedge clk);
  endtask

  // Open a superblock of a random stream, write some slots and close it
  task automatic gc_fill_one();
    int sb;
    int unsigned slots;
    stream_e stream;
    int unsigned pick = $urandom_range(99);
    if (pool_model <= int'(FREE_CRITICAL) + 1) stream = (pick < 70) ? STREAM_GC : STREAM_MAP;
    else if (pick < 30) stream = STREAM_HOT;
    else if (pick < 50) stream = STREAM_COLD;
    else if (pick < 75) stream = STREAM_GC;
    else stream = STREAM_MAP;
    gc_take(stream, sb);
    if (sb < 0) return;
    slots = $urandom_range(GC_FILL_MAX);
    if (stream == STREAM_MAP) slots = slots / 4;
    if ($urandom_range(9) == 0) slots = 0;
    for (int unsigned i = 0; i < slots; i++) push_inc(sb);
    wait_deltas();
    close_queue.push_back(sb);
    closed[sb] = 1;
  endtask

  function automatic int closed_members(bit map_kind);
    int members = 0;
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      if (closed[s] && !victim[s] && ((sb_stream[s] == STREAM_MAP) == map_kind)) members++;
    end
    return members;
  endfunction

  // Victim request; with exact set, the delta path is quiet and the choice is checked in full
  task automatic gc_pick(victim_kind_e kind, bit exact, output int sb);
    int unsigned seen = victims_seen;
    gc_victim_t answer;
    int best_bucket = 1 << 30;
    int best_erase = 1 << 30;
    bit any = 0;
    if (exact) quiesce();
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      if (closed[s] && !victim[s]) begin
        bit map = sb_stream[s] == STREAM_MAP;
        if (kind == VICTIM_MAP && map || kind == VICTIM_DATA && !map) begin
          any = 1;
          if (int'(gc_bucket(sb_count[s])) < best_bucket) best_bucket = gc_bucket(sb_count[s]);
        end
        if (kind == VICTIM_COLD && !map) begin
          any = 1;
          if (sb_erase[s] < best_erase) best_erase = sb_erase[s];
        end
      end
    end
    victim_queue.push_back(kind);
    for (int i = 0; i < 2000 && victims_seen == seen; i++) @(posedge clk);
    sb = -1;
    `CHECK(victims_seen == seen + 1, ("no answer to a %s victim request", kind.name()))
    if (victims_seen != seen + 1) return;
    answer = victim_log[$];
    `CHECK(answer.kind == kind,
           ("victim answer of kind %s for a %s request", answer.kind.name(), kind.name()))
    `CHECK(answer.found == any,
           ("%s victim found %0d, expected %0d", kind.name(), answer.found, any))
    if (!answer.found) return;
    sb = int'(answer.sb);
    `CHECK(closed[sb] && !victim[sb], ("victim %0d is not a closed superblock", sb))
    `CHECK(answer.stream == sb_stream[sb],
           ("victim %0d stream %s, expected %s", sb, answer.stream.name(), sb_stream[sb].name()))
    `CHECK(int'(answer.erase) == sb_erase[sb],
           ("victim %0d erase count %0d, expected %0d", sb, answer.erase, sb_erase[sb]))
    if (kind == VICTIM_COLD) begin
      `CHECK(sb_stream[sb] != STREAM_MAP, ("cold victim %0d is a map superblock", sb))
      `CHECK(sb_erase[sb] == best_erase,
             ("cold victim %0d has erase count %0d, lowest is %0d", sb, sb_erase[sb], best_erase))
    end
    if (exact) begin
      `CHECK(int'(answer.valid) == sb_count[sb],
             ("victim %0d reported %0d valid, model %0d", sb, answer.valid, sb_count[sb]))
      if (kind != VICTIM_COLD) begin
        `CHECK(
            int'(gc_bucket(sb_count[sb])) == best_bucket,
                ("%s victim %0d in bucket %0d, lowest non-empty is %0d", kind.name(), sb, gc_bucket(
                sb_count[sb]), best_bucket))
      end
    end else begin
      // Only decrements reach a closed superblock, so the count seen can only be at or above the
      // model's, which counts every decrement already sent
      `CHECK(int'(answer.valid) >= sb_count[sb],
             ("victim %0d reported %0d valid below model %0d", sb, answer.valid, sb_count[sb]))
      concurrent_picks++;
    end
    victim[sb] = 1;
    victim_count_at_pick[sb] = int'(answer.valid);
    zero_events[sb] = 0;
    cleared[sb] = 0;
  endtask

  // Random decrements of other closed superblocks, which move them across buckets
  function automatic void push_background_decrement();
    int candidates[$];
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      if (closed[s] && !victim[s] && sb_live[s].size() > 2) candidates.push_back(s);
    end
    if (candidates.size() != 0) push_dec(candidates[$urandom_range(candidates.size()-1)]);
  endfunction

  // Empty the victim, optionally with a clear behind queued decrements, then fence and erase it
  task automatic gc_reclaim(int sb, bit use_clear);
    int unsigned keep = use_clear ? $urandom_range(3) : 0;
    int unsigned fences_before = fences_done;
    longint unsigned start;
    while (sb_live[sb].size() > keep) begin
      push_dec(sb);
      if ($urandom_range(2) == 0) push_background_decrement();
    end
    if (use_clear) begin
      // The decrements just queued must be applied before the clear
      clear_queue.push_back(sb_t'(sb));
      cleared[sb] = 1;
      sb_live[sb].delete();
      sb_count[sb] = 0;
      if (keep != 0) zero_by_clear++;
    end
    wait_deltas();
    start = cycle;
    while (victim_count_at_pick[sb] != 0 && zero_events[sb] == 0 && cycle - start < 20000) begin
      @(posedge clk);
    end
    `CHECK(victim_count_at_pick[sb] == 0 || zero_events[sb] == 1,
           ("victim %0d: %0d zero events after it emptied", sb, zero_events[sb]))
    fence_queue.push_back(sb_t'(sb));
    start = cycle;
    while (fences_done == fences_before && cycle - start < 20000) @(posedge clk);
    `CHECK(fences_done == fences_before + 1, ("fence of victim %0d never met", sb))
    gc_erase(sb);
  endtask

  task automatic gc_erase(int sb);
    int unsigned erases_before = erases_done;
    longint unsigned start = cycle;
    erased_queue.push_back('{sb: sb_t'(sb), fail: 1'b0});
    while (erased_queue.size() != 0 || gc_blk_erased_valid) @(posedge clk);
    // The erase step ends when the superblock is back in the pool
    while (!gc_blk_erased_ready && cycle - start < 50000) @(posedge clk);
    wait_cycles(30);
    `CHECK(gc_blk_erased_ready, ("erase of superblock %0d never finished", sb))
    `CHECK(
        zero_events[sb] == (victim_count_at_pick[sb] != 0 ? 1 : 0),
        ("victim %0d: %0d zero events, count at pick %0d", sb, zero_events[sb], victim_count_at_pick[sb]))
    sb_erase[sb]++;
    sb_count[sb] = 0;
    for (int b = 0; b < DIES * PLANES; b++) blk_count[sb*DIES*PLANES+b] = 0;
    // A spare serves the whole block after the erase
    for (int b = 0; b < DIES * PLANES; b++) begin
      if (remapped[sb*DIES*PLANES+b] && remap_spare[sb*DIES*PLANES+b] != 13'h1FFF) begin
        remap_switch[sb*DIES*PLANES+b] = 8'd0;
      end
    end
    sb_live[sb].delete();
    victim[sb]   = 0;
    closed[sb]   = 0;
    granted[sb]  = 0;
    free_set[sb] = 1;
    pool_model++;
    refill_reserves();
    erases_done++;
    `CHECK(int'(blk_sched_free_count) == pool_model,
           ("free count %0d after an erase, expected %0d", blk_sched_free_count, pool_model))
    check_erased_entries(sb);
  endtask

  task automatic check_erased_entries(int sb);
    int unsigned idle = 0;
    while (idle < 20) begin
      @(posedge clk);
      idle = (u_blk_dram.writes_outstanding == 0) ? idle + 1 : 0;
    end
    for (int unsigned b = 0; b < DIES * PLANES; b++) begin
      int unsigned block = sb * DIES * PLANES + b;
      logic [255:0] data = u_blk_dram.read_line((BLK_BASE >> 5) + block / 4);
      logic [63:0] entry = data[(block%4)*64+:64];
      `CHECK(int'(entry[52:37]) == sb_erase[sb] && entry[63:53] == '0,
             ("erased block %0d: erase count %0d valid %0d, expected %0d and 0", block,
              entry[52:37], entry[63:53], sb_erase[sb]))
      if (!remapped[block]) begin
        `CHECK(entry[12:0] == 13'(sb) && entry[25:13] == 13'h1FFF &&
               entry[36:26] == (retired_of(block) ? 11'h400 : 11'h0),
               ("erased block %0d lost its other fields: %h", block, entry))
      end
    end
  endtask

  // One GC round per loop: fill up the closed set, pick a victim, reclaim it
  task automatic gc_rounds(int unsigned rounds, bit concurrent);
    for (int unsigned r = 0; r < rounds; r++) begin
      int sb;
      int unsigned pick = $urandom_range(99);
      victim_kind_e kind;
      bit exact;
      while (closed_members(
          0
      ) + closed_members(
          1
      ) < GC_CLOSED_TARGET &&
          pool_model + int'(gc_reserve_model) + int'(map_reserve_model) > 2) begin
        gc_fill_one();
      end
      if (pick < 50) kind = VICTIM_DATA;
      else if (pick < 75) kind = VICTIM_MAP;
      else kind = VICTIM_COLD;
      // Half the picks run while decrements of the closed set keep flowing
      exact = !concurrent || $urandom_range(1) == 0;
      if (!exact) begin
        for (int i = 0; i < 24; i++) push_background_decrement();
      end
      gc_pick(kind, exact, sb);
      lookup_enable = 1;
      pblock_enable = 1;
      if (sb >= 0) gc_reclaim(sb, $urandom_range(2) == 0);
    end
  endtask

  // Background traffic on the other ports, and DRAM backpressure that changes now and then
  bit gc_traffic = 0;

  task automatic gc_traffic_on();
    lookup_enable = 1;
    pblock_enable = 1;
    epoch_enable  = 1;
    gc_traffic    = 1;
  endtask

  always @(posedge clk) begin
    if (gc_traffic && $urandom_range(499) == 0) stall_percent = $urandom_range(70);
  end

  task automatic check_blk_gc_state();
    quiesce();
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      if (closed[s] || victim[s]) begin
        logic [MM_ERASE_W-1:0] erase = MM_ERASE_W'(u_blk.u_pool.u_info_ram.g_array.memory_q[s]);
        `CHECK(int'(erase) == sb_erase[s],
               ("superblock %0d erase count %0d in the table, model %0d", s, erase, sb_erase[s]))
      end
    end
    `CHECK(
        int'(blk_gc_status.map_closed) == closed_members(1),
            ("%0d closed map superblocks reported, model %0d", blk_gc_status.map_closed, closed_members(
            1)))
    `CHECK(blk_gc_status.closed_any == (closed_members(0) != 0), ("closed data flag wrong"))
    $display(
        "gc: %0d victims (%0d concurrent), %0d fences, %0d erases, %0d relinks, %0d zeroed by clear",
        victims_seen, concurrent_picks, fences_done, erases_done, relinks, zero_by_clear);
    $display("gc: %0d most-worn GC takes, %0d least-worn takes", most_worn_takes,
             lowest_wear_takes);
  endtask

  // GC PORT DRIVERS AND MONITORS
  always @(posedge clk) begin
    if (!rst_n) begin
      gc_blk_victim_req_valid <= 1'b0;
      gc_blk_clear_valid <= 1'b0;
      gc_blk_fence_valid <= 1'b0;
      gc_blk_erased_valid <= 1'b0;
    end else begin
      if (blk_gc_victim_valid) begin
        victim_log.push_back(blk_gc_victim);
        victims_seen++;
      end
      if (blk_gc_zero_valid) begin
        automatic int sb = int'(blk_gc_zero);
        `CHECK(sb < SUPERBLOCKS && victim[sb], ("zero event for superblock %0d, not a victim", sb))
        if (sb < SUPERBLOCKS) begin
          zero_events[sb]++;
          `CHECK(sb_count[sb] == 0 || cleared[sb],
                 ("zero event for victim %0d with %0d slots still counted", sb, sb_count[sb]))
        end
      end
      if (blk_gc_fence_done_valid) begin
        `CHECK(blk_gc_fence_done == fence_sb_sent, ("fence done for the wrong superblock"))
        foreach (epoch_reads[i]) begin
          `CHECK(epoch_reads[i].epoch == blk_epoch && epoch_reads[i].cycle > fence_accept_cycle,
                 ("fence met with a read of epoch %0d from cycle %0d outstanding (fence at %0d)",
                  epoch_reads[i].epoch, epoch_reads[i].cycle, fence_accept_cycle))
        end
        fences_done++;
      end
      if (u_blk.u_bucket.event_pop && !u_blk.u_bucket.event_head.link) relinks++;

      if (gc_blk_victim_req_valid && gc_blk_victim_req_ready) gc_blk_victim_req_valid <= 1'b0;
      if ((!gc_blk_victim_req_valid || gc_blk_victim_req_ready) && victim_queue.size() != 0) begin
        gc_blk_victim_req_valid <= 1'b1;
        gc_blk_victim_req <= victim_queue.pop_front();
      end
      if (gc_blk_clear_valid && gc_blk_clear_ready) gc_blk_clear_valid <= 1'b0;
      if ((!gc_blk_clear_valid || gc_blk_clear_ready) && clear_queue.size() != 0 &&
          xlt_queue.size() == 0) begin
        gc_blk_clear_valid <= 1'b1;
        gc_blk_clear <= clear_queue.pop_front();
      end
      if (gc_blk_fence_valid && gc_blk_fence_ready) begin
        gc_blk_fence_valid <= 1'b0;
        fence_accept_cycle = cycle;
        fence_sb_sent = gc_blk_fence;
      end
      if ((!gc_blk_fence_valid || gc_blk_fence_ready) && fence_queue.size() != 0) begin
        gc_blk_fence_valid <= 1'b1;
        gc_blk_fence <= fence_queue.pop_front();
      end
      if (gc_blk_erased_valid && gc_blk_erased_ready) gc_blk_erased_valid <= 1'b0;
      if ((!gc_blk_erased_valid || gc_blk_erased_ready) && erased_queue.size() != 0) begin
        gc_blk_erased_valid <= 1'b1;
        gc_blk_erased <= erased_queue.pop_front();
      end
    end
  end

  // LOCATION EPOCHS
  // Reads are counted in the epoch shown on blk_epoch and retired at random later. A held read
  // stays outstanding until the test lets it go.
  typedef struct {
    epoch_t epoch;
    longint unsigned cycle;
    bit held;
  } epoch_read_t;

  epoch_read_t epoch_reads[$];
  bit epoch_enable = 0;
  bit epoch_hold_next = 0;
  bit epoch_release_held = 0;
  int unsigned epoch_rate = 20;
  int unsigned epoch_reads_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_xlt_epoch_inc  <= '0;
      model_gtd_epoch_inc  <= '0;
      model_cmd_epoch_dec  <= '0;
      model_mshr_epoch_dec <= '0;
      epoch_reads.delete();
    end else begin
      epoch_event_t [3:0] decs;
      epoch_event_t [1:0] incs;
      decs = '0;
      incs = '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (epoch_reads.size() != 0 && $urandom_range(99) < epoch_rate * 2) begin
          automatic int unsigned index = $urandom_range(epoch_reads.size() - 1);
          if (!epoch_reads[index].held || epoch_release_held) begin
            decs[lane] = '{valid: 1'b1, epoch: epoch_reads[index].epoch};
            epoch_reads.delete(index);
            epoch_reads_done++;
          end
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if ((epoch_enable && $urandom_range(
                99
            ) < epoch_rate) || (lane == 0 && epoch_hold_next)) begin
          incs[lane] = '{valid: 1'b1, epoch: blk_epoch};
          epoch_reads.push_back('{epoch: blk_epoch, cycle: cycle,
                                held: lane == 0 && epoch_hold_next});
          if (lane == 0) epoch_hold_next = 0;
        end
      end
      model_xlt_epoch_inc  <= incs[0];
      model_gtd_epoch_inc  <= incs[1];
      model_cmd_epoch_dec  <= decs[1:0];
      model_mshr_epoch_dec <= decs[3:2];
    end
  end

  // A fence is not met while a read counted before it is outstanding, and is met once it retires
  task automatic gc_fence_test();
    int unsigned fences_before;
    longint unsigned start;
    epoch_enable = 1;
    wait_cycles(200);
    epoch_hold_next = 1;
    wait_cycles(2);
    fences_before = fences_done;
    fence_queue.push_back(sb_t'(1));
    wait_cycles(3000);
    `CHECK(fences_done == fences_before, ("fence met while a counted read was outstanding"))
    epoch_release_held = 1;
    start = cycle;
    while (fences_done == fences_before && cycle - start < 3000) @(posedge clk);
    epoch_release_held = 0;
    `CHECK(fences_done == fences_before + 1, ("fence not met after the read retired"))
    // Fences back to back under traffic
    for (int i = 0; i < 12; i++) begin
      fences_before = fences_done;
      fence_queue.push_back(sb_t'(i));
      start = cycle;
      while (fences_done == fences_before && cycle - start < 5000) @(posedge clk);
      `CHECK(fences_done == fences_before + 1, ("fence %0d under traffic never met", i))
    end
    epoch_enable = 0;
    while (epoch_reads.size() != 0) @(posedge clk);
    $display("epochs: %0d reads retired, %0d fences", epoch_reads_done, fences_done);
  endtask

  // Reserves are refilled from erased superblocks before the pool, GC first
  task automatic gc_reserve_test();
    int sb;
    int unsigned slots;
    // Use up the pool with GC and map takes, writing a few slots into some of them
    while (pool_model > 0 || gc_reserve_model || map_reserve_model) begin
      stream_e stream = ($urandom_range(1) == 0) ? STREAM_GC : STREAM_MAP;
      if (stream == STREAM_GC && !gc_reserve_model && pool_model == 0) stream = STREAM_MAP;
      if (stream == STREAM_MAP && !map_reserve_model && pool_model == 0) stream = STREAM_GC;
      gc_take(stream, sb);
      if (sb < 0) break;
      slots = $urandom_range(12);
      for (int unsigned i = 0; i < slots; i++) push_inc(sb);
      wait_deltas();
      close_queue.push_back(sb);
      closed[sb] = 1;
    end
    `CHECK(blk_sched_free_count == '0 && !blk_gc_status.free_any, ("pool not empty"))
    // First erase refills the GC reserve, the second the map reserve, the third the pool
    for (int round = 0; round < 6; round++) begin
      victim_kind_e kind = (round % 2 == 0) ? VICTIM_DATA : VICTIM_MAP;
      if (round % 2 == 1 && sb >= 0) continue;
      gc_pick(kind, 1, sb);
      if (sb < 0) continue;
      gc_reclaim(sb, 0);
      `CHECK(
          gc_reserve_model == 1 && map_reserve_model == (erases_done >= 2) &&
             pool_model == (erases_done >= 3 ? 1 : 0),
          ("reserves after erase %0d", erases_done))
      if (erases_done == 3) break;
    end
    `CHECK(erases_done == 3, ("only %0d superblocks reclaimed", erases_done))
    // GC and map takes then get the erased superblocks
    for (int i = 0; i < 2; i++) begin
      gc_take((i == 0) ? STREAM_GC : STREAM_MAP, sb);
      `CHECK(sb >= 0 && sb_erase[sb] == 1, ("take %0d after the refill", i))
    end
  endtask

  // MAIN
  initial begin
    string test;
    automatic int unsigned seed = 1;
    automatic longint unsigned cycles = 20000;
    automatic int unsigned rounds = 20;
    string geometry;
    if (!$value$plusargs("geometry=%s", geometry)) geometry = "small";
    if (geometry != NAME) begin
      wait (0);
    end
    active = 1;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));
    $display("test %s seed %0d geometry %s", test, seed, NAME);

    apply_reset();
    wait_init();
    format_and_check();

    case (test)
      "directed": begin
        directed_directory();
        directed_deltas();
        check_state();
        reformat_and_check();
        directed_remap();
        check_state();
        directed_takes();
        check_state();
      end
      "random": begin
        random_traffic(cycles);
        check_state();
        `CHECK(pblocks_done > 0 && lookups_done > 0 && updates_done > 0,
               ("random traffic did not reach every port"))
        `CHECK(racing_lookups > 0 && parked > 0 && line_merges > 0 && count_forwards > 0,
               ("random traffic missed a hazard"))
      end
      "remap": begin
        directed_remap();
        pblock_enable = 1;
        repeat (4) begin
          automatic int unsigned block = $urandom_range(BLOCKS - 1);
          automatic longint unsigned line = (BLK_BASE >> 5) + block / 4;
          automatic logic [255:0] data = u_blk_dram.read_line(line);
          remap_physical[block] = 13'($urandom_range(8191));
          remap_spare[block] = ($urandom_range(1) != 0) ? 13'h1FFF : 13'($urandom_range(4000));
          remap_switch[block] = 8'($urandom_range(PAGES_PER_BLOCK - 1));
          data[(block%4)*64+:26] = {remap_spare[block], remap_physical[block]};
          data[(block%4)*64+26+:8] = remap_switch[block];
          u_blk_dram.memory[line] = data;
          remap_queue.push_back('{sb: sb_t'(block / (DIES * PLANES)),
                                die: die_t'((block / PLANES) % DIES), plane: 2'(block % PLANES)});
          pblock_enable = 0;
          wait_cycles(200);
          remapped[block] = 1;
          pblock_enable   = 1;
          for (int page = 0; page < 16; page++) begin
            pblock_queue.push_back('{tag: '0, sb: sb_t'(block / (DIES * PLANES)),
                                   die: die_t'((block / PLANES) % DIES), page: page, planes: '1, from_table: 1'b0});
          end
          wait_cycles(cycles / 4);
        end
        check_state();
        `CHECK(pblocks_remapped_done > 50, ("only %0d remapped lookups", pblocks_remapped_done))
      end
      "slow_writes": begin
        // Answers must wait for write responses that come long after the line is updated
        latency_min = 200;
        latency_max = 400;
        directed_directory();
        latency_min = 2;
        latency_max = 80;
        check_state();
      end
      "format_bad_blocks": begin
        format_bad_blocks();
        check_state();
      end
      "format_table_full": begin
        format_table_full();
        check_state();
      end
      "load": load_test();
      "reset": begin
        // Reset lands at a random point of random traffic, then everything starts again
        random_traffic(cycles / 2 + $urandom_range(cycles / 4));
        apply_reset();
        `CHECK(!alloc_blk_take_ready && !sched_blk_pblock_req_ready && !mshr_gtd_lookup_ready,
               ("ports ready in the first cycle after reset"))
        // A block lookup presented from the first cycle waits for the sweep
        lookups_before_init = pblocks_done;
        pblock_queue.push_back('{tag: '0, sb: 3, die: 1, page: 2, planes: '1, from_table: 1'b0});
        wait_init();
        wait_cycles(10);
        `CHECK(pblock_expect.size() == 0 && pblocks_done == lookups_before_init + 1,
               ("block lookup from the first cycle after reset never answered"))
        format_and_check();
        random_traffic(cycles / 2);
        check_state();
      end
      "relocate": begin
        directed_relocation();
        check_state();
        check_gc_state();
      end
      "random_gc": begin
        gc_lookup_enable = 1;
        relocate_enable  = 1;
        lost_enable      = 1;
        random_traffic(cycles);
        check_state();
        check_gc_state();
        `CHECK(gc_lookups_done > 0 && relocations_won > 0 && relocations_lost > 0 &&
                   lost_won > 0 && lost_failed > 0, ("random traffic missed a GC case"))
      end
      // An empty data superblock closed in the cycle of a data victim request is alone in the
      // lowest bucket, so the pick must find it although its close is still in the pool
      "gc_close_pick": begin
        int sb;
        for (int i = 0; i < 4; i++) begin
          gc_take(STREAM_HOT, sb);
          if (sb < 0) break;
          for (int slot = 0; slot < 24; slot++) push_inc(sb);
          wait_deltas();
          close_queue.push_back(sb);
          closed[sb] = 1;
        end
        quiesce();
        gc_take(STREAM_COLD, sb);
        quiesce();
        if (sb >= 0) begin
          automatic int unsigned seen = victims_seen;
          close_queue.push_back(sb);
          closed[sb] = 1;
          victim_queue.push_back(VICTIM_DATA);
          for (int i = 0; i < 2000 && victims_seen == seen; i++) @(posedge clk);
          `CHECK(victims_seen == seen + 1, ("no answer to the data victim request"))
          if (victims_seen == seen + 1) begin
            `CHECK(victim_log[$].found && int'(victim_log[$].sb) == sb,
                   ("data victim %0d picked, expected superblock %0d closed with the request",
                    victim_log[$].sb, sb))
          end
        end
      end
      "gc", "gc_fence", "gc_reserve", "gc_reset": begin
        // gc_reset lands a reset in the middle of the first run, then runs again from a format
        for (int phase = 0; phase < ((test == "gc_reset") ? 2 : 1); phase++) begin
          if (phase == 1) begin
            gc_traffic = 0;
            apply_reset();
            `CHECK(!gc_blk_victim_req_ready && !gc_blk_clear_ready && !gc_blk_erased_ready,
                   ("GC ports ready in the first cycle after reset"))
            wait_init();
            format_and_check();
          end
          gc_traffic_on();
          if (test == "gc_fence") begin
            gc_fence_test();
          end else if (test == "gc_reserve") begin
            gc_reserve_test();
          end else begin
            fork
              gc_rounds(rounds, 1);
              begin
                if (test == "gc_reset" && phase == 0) wait_cycles(cycles);
                else wait (0);
              end
            join_any
            disable fork;
          end
        end
        check_state();
        check_blk_gc_state();
        if (test == "gc") begin
          `CHECK(relinks > 0 && concurrent_picks > 0 && erases_done > 0 && zero_by_clear > 0,
                 ("GC traffic missed a case"))
          `CHECK(most_worn_takes > 0 && lowest_wear_takes > 0,
                 ("no take chose between free superblocks of different wear"))
        end
      end
      default: begin
        bit known;
        fail_test(test, known);
        `CHECK(known, ("unknown test %s", test))
      end
    endcase

    wait_cycles(10);
    $display("%0d directory records taken, %0d entry writes checked against them",
             dir_records_seen, dir_writes_checked);
    `CHECK(dir_records_seen == 0 || dir_writes_checked != 0,
           ("%0d directory records and no entry write checked", dir_records_seen))
    $display("%0d write fences asked, %0d answered, %0d dropped by a reset", fences_asked,
             fences_answered, fences_dropped);
    `CHECK(fences_answered + fences_dropped == fences_asked,
           ("%0d write fences asked and %0d answered", fences_asked, fences_answered))
    if (errors != 0) begin
      $display("%0d checks failed", errors);
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
