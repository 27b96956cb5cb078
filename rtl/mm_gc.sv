// Garbage collection: victim choice, validity checks, relocation, erase and the wear-leveling swap.
module mm_gc
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // SUPERBLOCKS
    input  logic           [MM_SB_W:0] blk_gc_free_count,
    input  blk_gc_status_t             blk_gc_status,
    output logic                       gc_blk_victim_req_valid,
    input  logic                       gc_blk_victim_req_ready,
    output victim_kind_e               gc_blk_victim_req,
    input  logic                       blk_gc_victim_valid,
    input  gc_victim_t                 blk_gc_victim,
    input  logic                       blk_gc_zero_valid,
    input  sb_t                        blk_gc_zero,
    input  logic                       blk_gc_release_valid,
    output logic                       gc_blk_release_ready,
    input  gc_victim_t                 blk_gc_release,
    output logic                       gc_blk_clear_valid,
    input  logic                       gc_blk_clear_ready,
    output sb_t                        gc_blk_clear,
    output logic                       gc_blk_fence_valid,
    input  logic                       gc_blk_fence_ready,
    output sb_t                        gc_blk_fence,
    input  logic                       blk_gc_fence_done_valid,
    input  sb_t                        blk_gc_fence_done,
    output logic                       gc_blk_erased_valid,
    input  logic                       gc_blk_erased_ready,
    output gc_erased_t                 gc_blk_erased,
    output logic                       gc_fail_erase_valid,
    output fail_erase_t                gc_fail_erase,

    // TRANSLATION AND DIRECTORY
    output logic           gc_xlt_req_valid,
    input  logic           gc_xlt_req_ready,
    output xlt_req_t       gc_xlt_req,
    input  logic           xlt_gc_rsp_valid,
    input  xlt_rsp_t       xlt_gc_rsp,
    output logic           gc_gtd_lookup_valid,
    input  logic           gc_gtd_lookup_ready,
    output gc_gtd_lookup_t gc_gtd_lookup,
    input  logic           gtd_gc_loc_valid,
    input  gtd_gc_loc_t    gtd_gc_loc,
    output logic           gc_gtd_lost_valid,
    input  logic           gc_gtd_lost_ready,
    output gc_map_lost_t   gc_gtd_lost,

    // SCHEDULER
    output logic             gc_sched_read_valid,
    input  logic             gc_sched_read_ready,
    output flash_read_t      gc_sched_read,
    input  logic             sched_gc_read_done_valid,
    input  flash_read_done_t sched_gc_read_done,
    output logic             gc_sched_erase_valid,
    input  logic             gc_sched_erase_ready,
    output erase_req_t       gc_sched_erase,
    input  logic             sched_gc_erase_done_valid,
    input  erase_done_t      sched_gc_erase_done,

    // ALLOCATOR
    output logic                gc_alloc_page_valid,
    input  logic                gc_alloc_page_ready,
    output gc_page_t            gc_alloc_page,
    input  logic                alloc_gc_done_valid,
    input  gc_page_done_t       alloc_gc_done,
    input  logic                gtd_gc_done_valid,
    input  gc_page_done_t       gtd_gc_done,
    output logic                gc_alloc_map_hold,
    output logic          [1:0] gc_alloc_moving,

    // DRAM
    output logic    gc_dram_ar_valid,
    input  logic    gc_dram_ar_ready,
    output dram_a_t gc_dram_ar,
    input  logic    dram_gc_r_valid,
    input  dram_r_t dram_gc_r,
    output logic    gc_dram_aw_valid,
    input  logic    gc_dram_aw_ready,
    output dram_a_t gc_dram_aw,
    output logic    gc_dram_w_valid,
    input  logic    gc_dram_w_ready,
    output dram_w_t gc_dram_w,
    input  logic    dram_gc_b_valid,
    input  dram_b_t dram_gc_b,

    // JOURNAL
    output logic           gc_ckpt_event_valid,  // erase records
    input  logic           gc_ckpt_event_ready,
    output journal_event_t gc_ckpt_event,
    input  logic           ckpt_gc_event_ack,
    output logic           gc_ckpt_mark_valid,   // uncorrectable marks of data slots
    input  logic           gc_ckpt_mark_ready,
    output journal_event_t gc_ckpt_mark,
    input  logic           ckpt_gc_mark_ack,

    output gc_stat_t   gc_csr_stat,
    output irq_event_t gc_csr_irq,
    output logic       gc_csr_init_done,
    input  logic       csr_gc_format,
    input  logic       csr_gc_format_busy,  // from the format write to format done
    output logic       gc_csr_idle
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned UNIT_FLASH_BYTES = UNIT_SLOTS * 4096;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SUMMARY_BYTES + UNIT_FLASH_BYTES - 1) / UNIT_FLASH_BYTES;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned DATA_SLOTS = (UNITS - SUMMARY_UNITS) * UNIT_SLOTS;
  localparam int unsigned SUMMARY_SLOTS = (SUMMARY_BYTES + 4095) / 4096;
  localparam int unsigned SUMMARY_READS = (SUMMARY_SLOTS + MM_SLOTS_PER_PAGE - 1) / MM_SLOTS_PER_PAGE;
  // Each summary area is a whole number of plane pages, since summaries are read page by page
  localparam int unsigned SUMMARY_FRAMES = (SUMMARY_BYTES + 16383) / 16384 * MM_SLOTS_PER_PAGE;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned MAP_VICTIM_MIN = 1 + (MAP_PAGES * MM_SLOTS_PER_PAGE) / DATA_SLOTS;
  localparam int unsigned RETRY_W = 8;  // 255 cycles of wait after a request that found nothing
  localparam int unsigned LANE_DATA = 0;
  localparam int unsigned LANE_MAP = 1;
  localparam int unsigned PARKED = 4;  // parked victims that can still be erased
  localparam int unsigned PARKED_W = 2;

  // INITIALIZATION
  // Nothing needs a sweep, because every table entry is written before it is read.
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign gc_csr_init_done = init_done_q;

  // GC BUFFER
  logic   [MM_DRAM_ADDR_W-1:0] area_address_q[2];
  frame_t                      area_frame_q  [2];
  frame_t                      frame_base_q;
  frame_t                      token_frame_q;
  frame_t                      gc_frame;

  assign gc_frame = cfg.gc_base[MM_DRAM_ADDR_W-1:12];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      area_address_q[0] <= '0;
      area_address_q[1] <= '0;
      area_frame_q[0]   <= '0;
      area_frame_q[1]   <= '0;
      frame_base_q      <= '0;
      token_frame_q     <= '0;
    end else begin
      area_address_q[0] <= cfg.gc_base;
      area_address_q[1] <= cfg.gc_base + MM_DRAM_ADDR_W'(longint'(SUMMARY_FRAMES) * 4096);
      area_frame_q[0]   <= gc_frame;
      area_frame_q[1]   <= gc_frame + frame_t'(SUMMARY_FRAMES);
      frame_base_q      <= gc_frame + frame_t'(2 * SUMMARY_FRAMES);
      token_frame_q     <= gc_frame + frame_t'(2 * SUMMARY_FRAMES + MM_GC_FRAMES);
    end
  end

  // EVENTS FROM mm_blk AND mm_sched
  logic             zero_q;
  sb_t              zero_sb_q;
  logic             fence_done_q;
  sb_t              fence_done_sb_q;
  logic             read_done_q;
  flash_read_done_t read_done_data_q;
  logic             erase_done_q;
  erase_done_t      erase_done_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q       <= 1'b0;
      fence_done_q <= 1'b0;
      read_done_q  <= 1'b0;
      erase_done_q <= 1'b0;
    end else begin
      zero_q       <= blk_gc_zero_valid;
      fence_done_q <= blk_gc_fence_done_valid;
      read_done_q  <= sched_gc_read_done_valid;
      erase_done_q <= sched_gc_erase_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_gc_zero_valid) begin
      zero_sb_q <= blk_gc_zero;
    end
    if (blk_gc_fence_done_valid) begin
      fence_done_sb_q <= blk_gc_fence_done;
    end
    if (sched_gc_read_done_valid) begin
      read_done_data_q <= sched_gc_read_done;
    end
    if (sched_gc_erase_done_valid) begin
      erase_done_data_q <= sched_gc_erase_done;
    end
  end

  // Context bits 15:14 name the kind of read (0 summary, 1 slot, 3 token) and bit 13 the lane
  logic read_done_summary;
  logic read_done_slot;
  logic read_done_token;
  logic read_done_lane;
  logic erase_done_lane;

  assign read_done_summary = read_done_q && (read_done_data_q.ctx[MM_CTX_W-1-:2] == 2'b00);
  assign read_done_slot = read_done_q && (read_done_data_q.ctx[MM_CTX_W-1-:2] == 2'b01);
  assign read_done_token = read_done_q && (read_done_data_q.ctx[MM_CTX_W-1-:2] == 2'b11);
  assign read_done_lane = read_done_data_q.ctx[MM_CTX_W-3];
  assign erase_done_lane = erase_done_data_q.ctx[MM_CTX_W-3];

  // LANES
  logic           [              1:0] lane_start;
  logic                               start_empty;
  logic                               start_lost;
  sb_t                                start_sb;
  logic           [   MM_ERASE_W-1:0] start_erase;
  logic           [              1:0] lane_active;
  logic           [              1:0] lane_parked;
  logic           [              1:0] park_ready;
  logic           [              1:0] lane_scanning;
  logic           [              1:0] lane_ahead;
  sb_t                                lane_sb            [2];
  logic           [              1:0] summary_read_valid;
  logic           [              1:0] summary_read_ready;
  flash_read_t                        summary_read       [2];
  logic           [              1:0] scan_done;
  logic           [              1:0] lookups_busy;
  logic           [              1:0] frames_busy;
  logic           [              1:0] clear_valid;
  logic           [              1:0] clear_ready;
  logic           [              1:0] fence_valid;
  logic           [              1:0] fence_ready;
  logic           [              1:0] erase_valid;
  logic           [              1:0] erase_ready;
  erase_req_t                         erase_request      [2];
  logic           [              1:0] erased_valid;
  logic           [              1:0] erased_ready;
  gc_erased_t                         erased_report      [2];
  logic           [              1:0] record_valid;
  logic           [              1:0] record_ready;
  journal_event_t                     lane_record        [2];
  logic           [              1:0] record_ack;
  logic           [              1:0] token_request;
  logic           [SUMMARY_READS-1:0] token_lost         [2];
  logic           [              1:0] token_done;
  logic           [              1:0] token_unreadable;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic zero_match;
    logic fence_match;

    assign zero_match  = zero_q && (zero_sb_q == lane_sb[lane]);
    assign fence_match = fence_done_q && (fence_done_sb_q == lane_sb[lane]);

    mm_gc_lane #(
        .CHANNELS(CHANNELS),
        .WAYS(WAYS),
        .PLANES(PLANES),
        .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
        .LANE(lane),
        .SUMMARY_READS(SUMMARY_READS)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .area_frame        (area_frame_q[lane]),
        .start             (lane_start[lane]),
        .start_sb          (start_sb),
        .start_empty       (start_empty),
        .start_lost        (start_lost),
        .start_erase       (start_erase),
        .active            (lane_active[lane]),
        .parked            (lane_parked[lane]),
        .park_ready        (park_ready[lane]),
        .scanning          (lane_scanning[lane]),
        .ahead_of_drain    (lane_ahead[lane]),
        .sb                (lane_sb[lane]),
        .summary_read_valid(summary_read_valid[lane]),
        .summary_read_ready(summary_read_ready[lane]),
        .summary_read      (summary_read[lane]),
        .summary_done      (read_done_summary && (read_done_lane == 1'(lane))),
        .summary_done_ok   (read_done_data_q.status == FS_OK),
        .summary_done_index(read_done_data_q.ctx[MM_CTX_W-4:0]),
        .token_request     (token_request[lane]),
        .token_lost        (token_lost[lane]),
        .token_done        (token_done[lane]),
        .token_unreadable  (token_unreadable[lane]),
        .zero              (zero_match),
        .scan_done         (scan_done[lane]),
        .lookups_busy      (lookups_busy[lane]),
        .frames_busy       (frames_busy[lane]),
        .clear_valid       (clear_valid[lane]),
        .clear_ready       (clear_ready[lane]),
        .fence_valid       (fence_valid[lane]),
        .fence_ready       (fence_ready[lane]),
        .fence_done        (fence_match),
        .erase_valid       (erase_valid[lane]),
        .erase_ready       (erase_ready[lane]),
        .erase             (erase_request[lane]),
        .erase_done        (erase_done_q && (erase_done_lane == 1'(lane))),
        .erase_failed      (erase_done_data_q.status != FS_OK),
        .record_valid      (record_valid[lane]),
        .record_ready      (record_ready[lane]),
        .record            (lane_record[lane]),
        .record_ack        (record_ack[lane]),
        .erased_valid      (erased_valid[lane]),
        .erased_ready      (erased_ready[lane]),
        .erased            (erased_report[lane])
    );
  end

  // ERASE FAILS
  // Reported two cycles ahead of the erased report of the lane, so mm_fail is busy with them before
  // mm_blk sees the report.
  assign gc_fail_erase_valid = erase_done_q && erase_done_data_q.status == FS_ERASE_FAIL;
  assign gc_fail_erase = '{
          sb: lane_sb[erase_done_lane],
          die: die_t'(erase_done_data_q.ctx[MM_CTX_W-4:0]),
          fail_mask: erase_done_data_q.fail_mask
      };

  // VICTIM REQUESTS
  // A map victim goes first, then a data victim while the pool is low, then a wear-leveling one.
  // The pool also counts as low at or below the critical watermark, where host streams are held,
  // so a FREE_LOW set at or below FREE_CRITICAL cannot leave both GC and the host idle.
  typedef enum logic [1:0] {
    PICK_IDLE = 2'd0,
    PICK_SEND = 2'd1,
    PICK_WAIT = 2'd2
  } pick_state_e;

  pick_state_e                 pick_state_q;
  victim_kind_e                pick_kind_q;
  logic         [ RETRY_W-1:0] retry_q;
  logic                        pool_low;
  logic                        wear_due;
  logic                        map_opened;
  logic                        map_answer;
  logic                        map_wanted_q;
  logic                        map_due;
  logic                        map_ready;
  logic                        data_slot_offered;
  logic                        map_picking;
  logic                        map_pending;
  logic                        map_room;
  logic                        context_room;
  logic                        data_due;
  logic                        cold_due;
  logic                        pick_start;
  logic                        release_take;
  logic         [MM_ERASE_W:0] wear_floor;

  assign pool_low = (blk_gc_free_count < cfg.free_low) || (blk_gc_free_count <= cfg.free_critical);
  assign wear_floor = (MM_ERASE_W + 1)'(blk_gc_status.closed_min) +
      (MM_ERASE_W + 1)'(cfg.wear_threshold);
  assign wear_due = blk_gc_status.closed_any && blk_gc_status.free_any &&
      (wear_floor < (MM_ERASE_W + 1)'(blk_gc_status.free_max));
  assign map_opened = !lane_active[LANE_MAP] && blk_gc_status.map_reserve_open &&
      (blk_gc_status.map_closed >= (MM_SB_W + 1)'(MAP_VICTIM_MIN));
  assign map_answer = (pick_state_q == PICK_WAIT) && blk_gc_victim_valid &&
      (pick_kind_q == VICTIM_MAP);
  assign map_due = map_wanted_q && !lane_active[LANE_MAP];

  // mm_blk refills the map reserve from the pool within a few cycles, so the opening is kept until
  // a map victim is picked. Frames and contexts are kept back for it meanwhile. A format drops it
  // with the map superblocks it was meant for.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_wanted_q <= 1'b0;
    end else if (map_answer || csr_gc_format) begin
      map_wanted_q <= 1'b0;
    end else if (map_opened) begin
      map_wanted_q <= 1'b1;
    end
  end

  assign data_due = !lane_active[LANE_DATA] && pool_low;
  assign cold_due = !lane_active[LANE_DATA] && !pool_low && wear_due;

  // A map victim is taken only once a frame group and a context are free and no data slot waits
  // at mm_alloc, because from the pick on mm_alloc may not take one until the map victim is erased.
  assign map_picking = (pick_state_q != PICK_IDLE) && (pick_kind_q == VICTIM_MAP);
  assign map_pending = map_wanted_q || map_picking || lane_active[LANE_MAP];
  assign data_slot_offered = gc_alloc_page_valid && !gc_alloc_page.map;
  assign map_ready = map_due && map_room && context_room && !data_slot_offered;

  // A released checkpoint superblock takes the data lane ahead of any pick, and its erase needs
  // no scan because it has no valid slot
  assign release_take = (pick_state_q == PICK_IDLE) && init_done_q && !lane_active[LANE_DATA] &&
      !csr_gc_format_busy && blk_gc_release_valid;
  assign gc_blk_release_ready = release_take;

  // PARKED VICTIMS
  // A victim parked after a failed token read stays a VICTIM in mm_blk. Once writes or trims have
  // taken its count to zero, mm_blk reports it, and it takes the data lane like a released
  // checkpoint superblock, straight to its fence and erase. A park that finds the table full
  // keeps its superblock out of the pool until the next format or rebuild.
  logic [    PARKED-1:0] parked_valid_q;
  logic [    PARKED-1:0] parked_zero_q;
  sb_t                   parked_sb_q      [PARKED];
  logic [MM_ERASE_W-1:0] parked_erase_q   [PARKED];
  logic [MM_ERASE_W-1:0] lane_erase_q     [     2];
  logic                  park_any;
  logic                  park_lane;
  logic [    PARKED-1:0] park_free_onehot;
  logic                  park_free_any;
  logic [    PARKED-1:0] resume_onehot;
  logic                  resume_any;
  logic [  PARKED_W-1:0] resume_index;
  logic [  PARKED_W-1:0] park_free_index;
  logic                  resume_take;

  // The map lane parks first, and the data lane waits a cycle behind it
  assign park_ready[LANE_MAP] = 1'b1;
  assign park_ready[LANE_DATA] = !lane_parked[LANE_MAP];
  assign park_any = |lane_parked;
  assign park_lane = lane_parked[LANE_MAP];

  mm_prio_enc #(
      .WIDTH(PARKED)
  ) u_park_free (
      .request(~parked_valid_q),
      .valid  (park_free_any),
      .index  (park_free_index),
      .onehot (park_free_onehot)
  );

  mm_prio_enc #(
      .WIDTH(PARKED)
  ) u_resume_pick (
      .request(parked_valid_q & parked_zero_q),
      .valid  (resume_any),
      .index  (resume_index),
      .onehot (resume_onehot)
  );

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_start[lane]) begin
        lane_erase_q[lane] <= start_erase;
      end
    end
  end

  // A zero report in the cycle of the park is caught by the entry it fills
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_valid_q <= '0;
      parked_zero_q  <= '0;
    end else if (csr_gc_format) begin
      parked_valid_q <= '0;
      parked_zero_q  <= '0;
    end else begin
      for (int entry = 0; entry < PARKED; entry++) begin
        if (resume_take && resume_onehot[entry]) begin
          parked_valid_q[entry] <= 1'b0;
          parked_zero_q[entry]  <= 1'b0;
        end else if (park_any && park_free_any && park_free_onehot[entry]) begin
          parked_valid_q[entry] <= 1'b1;
          parked_zero_q[entry]  <= zero_q && (zero_sb_q == lane_sb[park_lane]);
        end else if (parked_valid_q[entry] && zero_q && (zero_sb_q == parked_sb_q[entry])) begin
          parked_zero_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_any && park_free_any) begin
      parked_sb_q[park_free_index]    <= lane_sb[park_lane];
      parked_erase_q[park_free_index] <= lane_erase_q[park_lane];
    end
  end

  assign resume_take = (pick_state_q == PICK_IDLE) && init_done_q && !lane_active[LANE_DATA] &&
      !csr_gc_format_busy && !blk_gc_release_valid && resume_any;

  assign pick_start = (pick_state_q == PICK_IDLE) && init_done_q && cfg.enable &&
      !csr_gc_format_busy && (retry_q == '0) && (map_ready || data_due || cold_due) &&
      !release_take && !resume_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_state_q <= PICK_IDLE;
    end else begin
      unique case (pick_state_q)
        PICK_IDLE: begin
          if (pick_start) begin
            pick_state_q <= PICK_SEND;
          end
        end
        PICK_SEND: begin
          if (gc_blk_victim_req_ready) begin
            pick_state_q <= PICK_WAIT;
          end
        end
        PICK_WAIT: begin
          if (blk_gc_victim_valid) begin
            pick_state_q <= PICK_IDLE;
          end
        end
        default: pick_state_q <= PICK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_kind_q <= VICTIM_DATA;
    end else if (pick_start) begin
      pick_kind_q <= map_ready ? VICTIM_MAP : (data_due ? VICTIM_DATA : VICTIM_COLD);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q <= '0;
    end else if (pick_state_q == PICK_WAIT && blk_gc_victim_valid && !blk_gc_victim.found) begin
      retry_q <= '1;
    end else if (retry_q != '0) begin
      retry_q <= retry_q - RETRY_W'(1);
    end
  end

  assign gc_blk_victim_req_valid = pick_state_q == PICK_SEND;
  assign gc_blk_victim_req = pick_kind_q;

  logic victim_taken;
  logic victim_map;

  assign victim_taken = (pick_state_q == PICK_WAIT) && blk_gc_victim_valid && blk_gc_victim.found;
  assign victim_map = pick_kind_q == VICTIM_MAP;
  assign lane_start[LANE_MAP] = victim_taken && victim_map;
  assign lane_start[LANE_DATA] = (victim_taken && !victim_map) || release_take || resume_take;
  assign start_sb = release_take ? blk_gc_release.sb :
      (resume_take ? parked_sb_q[resume_index] : blk_gc_victim.sb);
  assign start_empty = release_take || resume_take || blk_gc_victim.valid == '0;
  assign start_lost = !release_take && !resume_take && blk_gc_victim.summary_lost;
  assign start_erase = release_take ? blk_gc_release.erase :
      (resume_take ? parked_erase_q[resume_index] : blk_gc_victim.erase);

  // SCAN AND RELOCATION
  // A map victim holds the scan from its pick until all its slots are looked up, and the data
  // victim then resumes where it stopped.
  logic                 target_valid;
  logic                 target_lane;
  logic                 live_valid;
  logic                 live_ready;
  logic                 live_map;
  ppa_t                 live_ppa;
  lpn_t                 live_id;
  logic                 cas_valid;
  logic                 cas_ready;
  logic           [5:0] cas_frame;
  ppa_t                 cas_ppa;
  lpn_t                 cas_lpn;
  logic                 cas_done_valid;
  logic           [5:0] cas_done_frame;
  logic                 cas_done_ok;
  version_t             cas_done_version;
  logic                 mark_record_valid;
  logic                 mark_record_ready;
  journal_event_t       mark_record;
  logic                 mark_record_ack;
  logic                 mark_unc_valid;
  lpn_t                 mark_unc_lpn;
  logic                 mark_lost_valid;
  logic                 slot_read_valid;
  logic                 slot_read_ready;
  flash_read_t          slot_read;
  logic                 stat_relocated;
  logic                 stat_lost_swap;
  logic                 data_hold;
  logic           [1:0] frames_in_transit;

  assign target_lane  = lane_ahead[LANE_MAP];
  assign target_valid = lane_ahead[LANE_MAP] ? lane_scanning[LANE_MAP] : lane_scanning[LANE_DATA];

  mm_gc_scan #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_scan (
      .clk                (clk),
      .rst_n              (rst_n),
      .area_address       (area_address_q),
      .lane_sb            (lane_sb),
      .lane_start         (lane_start),
      .target_valid       (target_valid),
      .target_lane        (target_lane),
      .scan_done          (scan_done),
      .lookups_busy       (lookups_busy),
      .map_pending        (map_pending),
      .context_room       (context_room),
      .gc_dram_ar_valid   (gc_dram_ar_valid),
      .gc_dram_ar_ready   (gc_dram_ar_ready),
      .gc_dram_ar         (gc_dram_ar),
      .dram_gc_r_valid    (dram_gc_r_valid),
      .dram_gc_r          (dram_gc_r),
      .gc_xlt_req_valid   (gc_xlt_req_valid),
      .gc_xlt_req_ready   (gc_xlt_req_ready),
      .gc_xlt_req         (gc_xlt_req),
      .xlt_gc_rsp_valid   (xlt_gc_rsp_valid),
      .xlt_gc_rsp         (xlt_gc_rsp),
      .gc_gtd_lookup_valid(gc_gtd_lookup_valid),
      .gc_gtd_lookup_ready(gc_gtd_lookup_ready),
      .gc_gtd_lookup      (gc_gtd_lookup),
      .gtd_gc_loc_valid   (gtd_gc_loc_valid),
      .gtd_gc_loc         (gtd_gc_loc),
      .live_valid         (live_valid),
      .live_ready         (live_ready),
      .live_map           (live_map),
      .live_ppa           (live_ppa),
      .live_id            (live_id),
      .cas_valid          (cas_valid),
      .cas_ready          (cas_ready),
      .cas_frame          (cas_frame),
      .cas_ppa            (cas_ppa),
      .cas_lpn            (cas_lpn),
      .cas_done_valid     (cas_done_valid),
      .cas_done_frame     (cas_done_frame),
      .cas_done_ok        (cas_done_ok),
      .cas_done_version   (cas_done_version)
  );

  mm_gc_move #(
      .PLANES(PLANES)
  ) u_move (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_base         (frame_base_q),
      .map_pending        (map_pending),
      .data_hold          (data_hold),
      .map_room           (map_room),
      .live_valid         (live_valid),
      .live_ready         (live_ready),
      .live_map           (live_map),
      .live_ppa           (live_ppa),
      .live_id            (live_id),
      .read_valid         (slot_read_valid),
      .read_ready         (slot_read_ready),
      .read               (slot_read),
      .read_done_valid    (read_done_slot),
      .read_done          (read_done_data_q),
      .gc_alloc_page_valid(gc_alloc_page_valid),
      .gc_alloc_page_ready(gc_alloc_page_ready),
      .gc_alloc_page      (gc_alloc_page),
      .alloc_gc_done_valid(alloc_gc_done_valid),
      .alloc_gc_done      (alloc_gc_done),
      .gtd_gc_done_valid  (gtd_gc_done_valid),
      .gtd_gc_done        (gtd_gc_done),
      .cas_valid          (cas_valid),
      .cas_ready          (cas_ready),
      .cas_frame          (cas_frame),
      .cas_ppa            (cas_ppa),
      .cas_lpn            (cas_lpn),
      .cas_done_valid     (cas_done_valid),
      .cas_done_ok        (cas_done_ok),
      .cas_done_version   (cas_done_version),
      .gc_gtd_lost_valid  (gc_gtd_lost_valid),
      .gc_gtd_lost_ready  (gc_gtd_lost_ready),
      .gc_gtd_lost        (gc_gtd_lost),
      .mark_record_valid  (mark_record_valid),
      .mark_record_ready  (mark_record_ready),
      .mark_record        (mark_record),
      .mark_record_ack    (mark_record_ack),
      .mark_unc_valid     (mark_unc_valid),
      .mark_unc_lpn       (mark_unc_lpn),
      .mark_lost_valid    (mark_lost_valid),
      .frames_busy        (frames_busy),
      .frames_in_transit  (frames_in_transit),
      .stat_relocated     (stat_relocated),
      .stat_lost_swap     (stat_lost_swap)
  );

  // SUMMARY FROM TOKENS
  logic        token_read_valid;
  logic        token_read_ready;
  flash_read_t token_read;

  mm_gc_token #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUMMARY_READS(SUMMARY_READS)
  ) u_token (
      .clk             (clk),
      .rst_n           (rst_n),
      .area_address    (area_address_q),
      .token_frame     (token_frame_q),
      .request         (token_request),
      .lane_sb         (lane_sb),
      .lost            (token_lost),
      .done            (token_done),
      .unreadable      (token_unreadable),
      .read_valid      (token_read_valid),
      .read_ready      (token_read_ready),
      .read            (token_read),
      .read_done_valid (read_done_token),
      .read_done       (read_done_data_q),
      .gc_dram_aw_valid(gc_dram_aw_valid),
      .gc_dram_aw_ready(gc_dram_aw_ready),
      .gc_dram_aw      (gc_dram_aw),
      .gc_dram_w_valid (gc_dram_w_valid),
      .gc_dram_w_ready (gc_dram_w_ready),
      .gc_dram_w       (gc_dram_w),
      .dram_gc_b_valid (dram_gc_b_valid)
  );

  // FLASH READS
  // The map summary goes first, then slot reads, token reads and the data summary. Each output
  // register below loads whenever it is empty or being taken, so the choice may change while the
  // port waits.
  logic        read_in_valid;
  logic        read_in_ready;
  flash_read_t read_in;

  always_comb begin
    read_in_valid = 1'b1;
    read_in = summary_read[LANE_DATA];
    summary_read_ready = '0;
    slot_read_ready = 1'b0;
    token_read_ready = 1'b0;
    if (summary_read_valid[LANE_MAP]) begin
      read_in = summary_read[LANE_MAP];
      summary_read_ready[LANE_MAP] = read_in_ready;
    end else if (slot_read_valid) begin
      read_in = slot_read;
      slot_read_ready = read_in_ready;
    end else if (token_read_valid) begin
      read_in = token_read;
      token_read_ready = read_in_ready;
    end else if (summary_read_valid[LANE_DATA]) begin
      summary_read_ready[LANE_DATA] = read_in_ready;
    end else begin
      read_in_valid = 1'b0;
    end
  end

  logic read_valid_q;

  assign read_in_ready = !read_valid_q || gc_sched_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read_in_ready) begin
      read_valid_q <= read_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_in_valid && read_in_ready) begin
      gc_sched_read <= read_in;
    end
  end

  assign gc_sched_read_valid = read_valid_q;

  // FINISHING REQUESTS
  // Each port takes the map lane first
  logic clear_grant;
  logic fence_grant;
  logic erase_grant;
  logic erased_grant;
  logic clear_in_ready;
  logic fence_in_ready;
  logic erase_in_ready;
  logic erased_in_ready;

  assign clear_grant = clear_valid[LANE_MAP];
  assign fence_grant = fence_valid[LANE_MAP];
  assign erase_grant = erase_valid[LANE_MAP];
  assign erased_grant = erased_valid[LANE_MAP];

  assign clear_ready[LANE_MAP] = clear_grant && clear_in_ready;
  assign clear_ready[LANE_DATA] = !clear_grant && clear_in_ready;
  assign fence_ready[LANE_MAP] = fence_grant && fence_in_ready;
  assign fence_ready[LANE_DATA] = !fence_grant && fence_in_ready;
  assign erase_ready[LANE_MAP] = erase_grant && erase_in_ready;
  assign erase_ready[LANE_DATA] = !erase_grant && erase_in_ready;
  assign erased_ready[LANE_MAP] = erased_grant && erased_in_ready;
  assign erased_ready[LANE_DATA] = !erased_grant && erased_in_ready;

  logic clear_valid_q;
  logic fence_valid_q;
  logic erase_valid_q;
  logic erased_valid_q;

  assign clear_in_ready  = !clear_valid_q || gc_blk_clear_ready;
  assign fence_in_ready  = !fence_valid_q || gc_blk_fence_ready;
  assign erase_in_ready  = !erase_valid_q || gc_sched_erase_ready;
  assign erased_in_ready = !erased_valid_q || gc_blk_erased_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q  <= 1'b0;
      fence_valid_q  <= 1'b0;
      erase_valid_q  <= 1'b0;
      erased_valid_q <= 1'b0;
    end else begin
      if (clear_in_ready) begin
        clear_valid_q <= |clear_valid;
      end
      if (fence_in_ready) begin
        fence_valid_q <= |fence_valid;
      end
      if (erase_in_ready) begin
        erase_valid_q <= |erase_valid;
      end
      if (erased_in_ready) begin
        erased_valid_q <= |erased_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear_in_ready && |clear_valid) begin
      gc_blk_clear <= lane_sb[clear_grant];
    end
    if (fence_in_ready && |fence_valid) begin
      gc_blk_fence <= lane_sb[fence_grant];
    end
    if (erase_in_ready && |erase_valid) begin
      gc_sched_erase <= erase_request[erase_grant];
    end
    if (erased_in_ready && |erased_valid) begin
      gc_blk_erased <= erased_report[erased_grant];
    end
  end

  assign gc_blk_clear_valid   = clear_valid_q;
  assign gc_blk_fence_valid   = fence_valid_q;
  assign gc_sched_erase_valid = erase_valid_q;
  assign gc_blk_erased_valid  = erased_valid_q;

  // JOURNAL RECORDS
  // Each record class has its own register and port, because a JR_UNC can wait at the journal
  // reserve and must not hold back an erase record. The map lane goes ahead of the data lane, and
  // the erase acknowledges return in the order the records were taken.
  localparam int unsigned LANE_COUNT_W = 2;

  logic                              record_in_valid;
  logic                              record_in_lane;
  logic                              record_in_ready;
  logic                              record_valid_q;
  logic                              record_lane_q;
  journal_event_t                    record_q;
  logic                              record_taken;
  logic                              record_ack_q;
  logic                              record_ack_valid;
  logic                              record_ack_lane;
  logic                              record_ack_in_ready;
  logic           [LANE_COUNT_W-1:0] record_ack_count;
  logic                              record_ack_almost_full;
  logic                              mark_valid_q;
  journal_event_t                    mark_record_q;

  assign record_in_valid = |record_valid;
  assign record_in_lane = record_valid[LANE_MAP] ? 1'(LANE_MAP) : 1'(LANE_DATA);
  assign record_in_ready = !record_valid_q || gc_ckpt_event_ready;
  assign record_ready[LANE_MAP] = record_in_ready && record_valid[LANE_MAP];
  assign record_ready[LANE_DATA] = record_in_ready && record_valid[LANE_DATA] &&
      !record_valid[LANE_MAP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (record_in_ready) begin
      record_valid_q <= record_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (record_in_ready && record_in_valid) begin
      record_q <= lane_record[record_in_lane];
      record_lane_q <= record_in_lane;
    end
  end

  assign gc_ckpt_event_valid = record_valid_q;
  assign gc_ckpt_event = record_q;
  assign record_taken = record_valid_q && gc_ckpt_event_ready;

  // An acknowledge is taken a cycle late, so one in the cycle of acceptance still finds its entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_ack_q <= 1'b0;
    end else begin
      record_ack_q <= ckpt_gc_event_ack;
    end
  end

  mm_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_record_acks (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (record_taken),
      .in_ready   (record_ack_in_ready),
      .in_data    (record_lane_q),
      .out_valid  (record_ack_valid),
      .out_ready  (record_ack_q),
      .out_data   (record_ack_lane),
      .count      (record_ack_count),
      .almost_full(record_ack_almost_full)
  );

  assign record_ack[LANE_MAP] = record_ack_q && record_ack_lane == 1'(LANE_MAP);
  assign record_ack[LANE_DATA] = record_ack_q && record_ack_lane == 1'(LANE_DATA);

  // The data mark engine has at most one record out, so its acknowledge needs no queue
  assign mark_record_ready = !mark_valid_q || gc_ckpt_mark_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else if (mark_record_ready) begin
      mark_valid_q <= mark_record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_record_ready && mark_record_valid) begin
      mark_record_q <= mark_record;
    end
  end

  assign gc_ckpt_mark_valid = mark_valid_q;
  assign gc_ckpt_mark = mark_record_q;
  assign mark_record_ack = ckpt_gc_mark_ack;

  // INTERRUPTS
  // A data slot marked uncorrectable is logged like an uncorrectable host read
  irq_event_t irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= '0;
    end else begin
      irq_q <= '{
          pool_empty: 1'b0,
          read_unc: mark_unc_valid,
          read_unc_lpn: mark_unc_lpn,
          map_unc: mark_lost_valid,
          program_fail: 1'b0,
          erase_fail: 1'b0
      };
    end
  end

  assign gc_csr_irq = irq_q;

  // MAP WRITE-BACK HOLD
  assign gc_alloc_map_hold = lane_active[LANE_MAP];

  // RELOCATIONS ON THEIR WAY
  // mm_alloc pads a partial GC or map unit only while this is clear, so a victim ends with at most
  // one padded unit. Each lane can use more frames than its partial unit holds (the map lane its
  // own groups, the data lane the frames below them), so the scan never waits on that unit alone.
  logic [1:0] moving_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moving_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        moving_q[lane] <= frames_in_transit[lane] || lane_ahead[lane] || lookups_busy[lane];
      end
    end
  end

  assign gc_alloc_moving = moving_q;
  assign data_hold = map_picking || lane_active[LANE_MAP] ||
      (map_due && retry_q == '0 && map_room && context_room);

  // IDLE FOR A FORMAT
  // A format request is held until GC has no victim left, because its erased report would put an
  // old superblock into the new pool a second time. Nothing starts while a format is busy, so the
  // idle flag holds once it is set.
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= lane_active == '0 && pick_state_q == PICK_IDLE && !pick_start && !release_take &&
          !read_valid_q && !clear_valid_q && !fence_valid_q && !erase_valid_q && !erased_valid_q &&
          !record_valid_q && !record_ack_valid && !mark_valid_q;
    end
  end

  assign gc_csr_idle = idle_q;

  // STATISTICS
  logic     reserve_open_q;
  gc_stat_t stat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_open_q <= 1'b0;
      stat_q         <= '0;
    end else begin
      reserve_open_q          <= blk_gc_status.map_reserve_open;
      stat_q.victim           <= victim_taken || release_take;
      stat_q.map_victim       <= victim_taken && victim_map;
      stat_q.wear_swap        <= victim_taken && (pick_kind_q == VICTIM_COLD);
      stat_q.erase            <= gc_blk_erased_valid && gc_blk_erased_ready;
      stat_q.relocated        <= stat_relocated;
      stat_q.lost_swap        <= stat_lost_swap;
      stat_q.map_reserve_open <= blk_gc_status.map_reserve_open && !reserve_open_q;
      stat_q.map_lost         <= mark_lost_valid;
    end
  end

  assign gc_csr_stat = stat_q;

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{dram_gc_b,
      blk_gc_victim.kind, blk_gc_victim.stream, blk_gc_release.found, blk_gc_release.kind,
      blk_gc_release.stream, blk_gc_release.valid, blk_gc_release.summary_lost, 32'(SUPERBLOCKS),
      erase_done_data_q.ctx,
      read_done_data_q.ctx, cfg, record_ack_in_ready, record_ack_count,
      record_ack_almost_full, cas_done_frame};

endmodule
