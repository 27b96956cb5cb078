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
    parameter int unsigned LOGICAL_PAGES = 20_000_000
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
  localparam int unsigned DATA_SBS = 8;  // superblocks used for data-slot deltas
  localparam int unsigned FREE_CRITICAL = 6;
  localparam logic [MM_DRAM_ADDR_W-1:0] DIR_BASE = 40'h01_0000_0000;
  localparam logic [MM_DRAM_ADDR_W-1:0] BLK_BASE = 40'h02_0000_0000;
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

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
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
  logic gtd_gc_loc_valid;
  gtd_gc_loc_t gtd_gc_loc;
  epoch_t blk_epoch;
  epoch_event_t gtd_blk_epoch_inc;
  logic gtd_blk_delta_valid;
  blk_delta_t gtd_blk_delta;
  logic blk_gtd_delta_afull;
  logic csr_gtd_format;
  logic gtd_csr_format_done;
  logic gtd_csr_init_done;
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
  logic csr_blk_remap_valid;
  blk_remap_t csr_blk_remap;
  logic csr_blk_format;
  logic blk_csr_format_done;
  irq_event_t blk_csr_irq;
  logic blk_csr_init_done;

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
      .blk_epoch                  (blk_epoch),
      .gtd_blk_epoch_inc          (gtd_blk_epoch_inc),
      .gtd_blk_delta_valid        (gtd_blk_delta_valid),
      .gtd_blk_delta              (gtd_blk_delta),
      .blk_gtd_delta_afull        (blk_gtd_delta_afull),
      .csr_gtd_format             (csr_gtd_format),
      .gtd_csr_format_done        (gtd_csr_format_done),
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
      .gtd_csr_init_done          (gtd_csr_init_done)
  );

  mm_blk #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS)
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
      .sched_blk_pblock_req_valid(sched_blk_pblock_req_valid),
      .sched_blk_pblock_req_ready(sched_blk_pblock_req_ready),
      .sched_blk_pblock_req      (sched_blk_pblock_req),
      .blk_sched_pblock_rsp_valid(blk_sched_pblock_rsp_valid),
      .blk_sched_pblock_rsp      (blk_sched_pblock_rsp),
      .blk_sched_free_count      (blk_sched_free_count),
      .csr_blk_remap_valid       (csr_blk_remap_valid),
      .csr_blk_remap             (csr_blk_remap),
      .csr_blk_format            (csr_blk_format),
      .blk_csr_format_done       (blk_csr_format_done),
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
      .blk_csr_init_done         (blk_csr_init_done)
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

  tb_gtd_blk_dram u_blk_dram (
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
      if (u_gtd.install_valid && u_gtd.valid_s1 && u_gtd.install_index == u_gtd.index_s1) begin
        install_forwards++;
      end
      if (u_blk.u_delta.op_pop && u_blk.u_delta.head_hit) line_merges++;
      if (u_blk.u_delta.valid_s2 && u_blk.u_delta.valid_s1 &&
          u_blk.u_delta.sb_s2 == u_blk.u_delta.sb_s1) begin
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
      csr_blk_remap_valid <= 1'b0;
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
          `CHECK(gtd_mshr_wb_done == update_expect[mpn], ("write-back done payload mismatch"))
          update_finished[update_order_of_mpn[mpn]] = cycle;
          note_answered(mpn);
          update_busy.delete(mpn);
          updates_done++;
        end
      end

      if (gtd_blk_delta_valid) begin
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
        delta.dec_valid = old != MM_PPA_UNMAPPED;
        delta.dec_ppa = delta.dec_valid ? ppa_t'(old) : ppa_t'(MM_PPA_UNMAPPED);
        delta.count = 3'd4;
        gtd_delta_expect[int'(alloc_gtd_update.ppa)] = delta;
        dir_model[mpn] = int'(alloc_gtd_update.ppa);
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
      csr_blk_remap_valid <= 1'b0;
      if (remap_queue.size() != 0) begin
        csr_blk_remap_valid <= 1'b1;
        csr_blk_remap <= remap_queue.pop_front();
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
        sched_blk_pblock_req_valid <= 1'b1;
        sched_blk_pblock_req <= request;
      end
    end
  end

  `include "tb_gtd_blk_gc.svh"

  // SEQUENCES
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    csr_gtd_format = 1'b0;
    csr_blk_format = 1'b0;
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
        `CHECK(entry[12:0] == 13'(sb) && entry[25:13] == 13'h1FFF && entry[52:26] == '0,
               ("block-table entry %0d fields %h", block, entry))
      end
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
      busy |= u_gtd_dram.writes_outstanding != 0;
      busy |= gc_busy();
      idle = busy ? 0 : idle + 1;
    end
  endtask

  task automatic check_state();
    int unsigned mismatches = 0;
    quiesce();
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
      int actual = int'(u_blk.u_delta.u_count_ram.g_array.memory_q[s]);
      `CHECK(actual == sb_count[s],
             ("superblock %0d count %0d, expected %0d", s, actual, sb_count[s]))
    end
    check_block_table();
    // Superblock states of granted superblocks
    for (int s = 0; s < SUPERBLOCKS; s++) begin
      if (granted[s]) begin
        sb_info_t info = u_blk.u_pool.u_info_ram.g_array.memory_q[s];
        `CHECK(info.state == (closed[s] ? SB_CLOSED : SB_OPEN),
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
      pblock_queue.push_back('{tag: '0, sb: 5, die: 2, page: page});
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
      pblock_queue.push_back('{tag: '0, sb: 5, die: 2, page: page});
      pblock_queue.push_back('{tag: '0, sb: 9, die: die_t'(DIES - 1), page: page});
      pblock_queue.push_back('{tag: '0, sb: 5, die: 3, page: page});
    end
    wait_cycles(500);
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

  // MAIN
  initial begin
    string test;
    automatic int unsigned seed = 1;
    automatic longint unsigned cycles = 20000;
    string geometry;
    if (!$value$plusargs("geometry=%s", geometry)) geometry = "small";
    if (geometry != NAME) begin
      wait (0);
    end
    active = 1;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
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
                                   die: die_t'((block / PLANES) % DIES), page: page});
          end
          wait_cycles(cycles / 4);
        end
        check_state();
        `CHECK(pblocks_remapped_done > 50, ("only %0d remapped lookups", pblocks_remapped_done))
      end
      "reset": begin
        // Reset lands at a random point of random traffic, then everything starts again
        random_traffic(cycles / 2 + $urandom_range(cycles / 4));
        apply_reset();
        `CHECK(!alloc_blk_take_ready && !sched_blk_pblock_req_ready && !mshr_gtd_lookup_ready,
               ("ports ready in the first cycle after reset"))
        // A block lookup presented from the first cycle waits for the sweep
        lookups_before_init = pblocks_done;
        pblock_queue.push_back('{tag: '0, sb: 3, die: 1, page: 2});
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
        random_traffic(cycles);
        check_state();
        check_gc_state();
        `CHECK(gc_lookups_done > 0 && relocations_won > 0 && relocations_lost > 0,
               ("random traffic missed a GC case"))
      end
      default: begin
        `CHECK(0, ("unknown test %s", test))
      end
    endcase

    wait_cycles(10);
    if (errors != 0) begin
      $display("%0d checks failed", errors);
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
