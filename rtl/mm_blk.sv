// Block and superblock state: valid counts, free pool, reserves and physical block lookup.
module mm_blk
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Only the block-table base and the critical watermark are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    xlt_blk_delta_valid,
    input  blk_delta_t              xlt_blk_delta,
    output logic                    blk_xlt_delta_afull,
    input  logic                    gtd_blk_delta_valid,
    input  blk_delta_t              gtd_blk_delta,
    output logic                    blk_gtd_delta_afull,
    input  logic                    alloc_blk_take_valid,
    output logic                    alloc_blk_take_ready,
    input  stream_e                 alloc_blk_take,
    output logic                    blk_alloc_grant_valid,
    output sb_grant_t               blk_alloc_grant,
    input  logic                    alloc_blk_close_valid,
    input  sb_t                     alloc_blk_close,
    input  logic                    sched_blk_pblock_req_valid,
    output logic                    sched_blk_pblock_req_ready,
    input  pblock_req_t             sched_blk_pblock_req,
    output logic                    blk_sched_pblock_rsp_valid,
    output pblock_rsp_t             blk_sched_pblock_rsp,
    output logic        [MM_SB_W:0] blk_sched_free_count,
    input  logic                    csr_blk_remap_valid,
    input  blk_remap_t              csr_blk_remap,
    input  logic                    csr_blk_format,
    output logic                    blk_csr_format_done,
    output logic                    blk_dram_ar_valid,
    input  logic                    blk_dram_ar_ready,
    output dram_a_t                 blk_dram_ar,
    input  logic                    dram_blk_r_valid,
    input  dram_r_t                 dram_blk_r,
    output logic                    blk_dram_aw_valid,
    input  logic                    blk_dram_aw_ready,
    output dram_a_t                 blk_dram_aw,
    output logic                    blk_dram_w_valid,
    input  logic                    blk_dram_w_ready,
    output dram_w_t                 blk_dram_w,
    input  logic                    dram_blk_b_valid,
    input  dram_b_t                 dram_blk_b,
    output irq_event_t              blk_csr_irq,
    output logic                    blk_csr_init_done
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned ENTRIES = SUPERBLOCKS * DIES * PLANES;  // block-table entries
  localparam int unsigned ENTRIES_PER_BEAT = MM_DRAM_DATA_W / 64;
  localparam int unsigned BEATS = ENTRIES / ENTRIES_PER_BEAT;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS);
  localparam int unsigned LINE_BYTES_W = 5;
  localparam int unsigned DELTA_IDS = 8;  // read and write ids 0 to 7 belong to the deltas
  localparam int unsigned FORMAT_ID = 16;  // write id of format bursts

  typedef enum logic [2:0] {
    FORMAT_IDLE,
    FORMAT_DRAIN,
    FORMAT_ADDRESS,
    FORMAT_DATA,
    FORMAT_WAIT
  } format_state_e;

  format_state_e format_state_q;
  logic hold;
  logic sweep_start;
  logic init_done_q;

  // SUBUNITS
  logic delta_sweep_done;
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
  logic pool_sweep_done;
  logic pool_quiet;
  logic pool_empty;
  logic pblock_sweep_done;
  logic pblock_quiet;
  logic pblock_ar_valid;
  logic pblock_ar_ready;
  dram_a_t pblock_ar;
  logic delta_r_valid;
  logic pblock_r_valid;
  logic delta_b_valid;

  assign delta_r_valid  = dram_blk_r_valid && dram_blk_r.id < MM_DRAM_LID_W'(DELTA_IDS);
  assign pblock_r_valid = dram_blk_r_valid && dram_blk_r.id >= MM_DRAM_LID_W'(DELTA_IDS);
  assign delta_b_valid  = dram_blk_b_valid && dram_blk_b.id < MM_DRAM_LID_W'(DELTA_IDS);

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
      .sweep_start        (sweep_start),
      .sweep_done         (delta_sweep_done),
      .quiet              (delta_quiet),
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

  mm_blk_pool #(
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .free_critical        (cfg.free_critical),
      .alloc_blk_take_valid (alloc_blk_take_valid),
      .alloc_blk_take_ready (alloc_blk_take_ready),
      .alloc_blk_take       (alloc_blk_take),
      .blk_alloc_grant_valid(blk_alloc_grant_valid),
      .blk_alloc_grant      (blk_alloc_grant),
      .alloc_blk_close_valid(alloc_blk_close_valid),
      .alloc_blk_close      (alloc_blk_close),
      .free_count           (blk_sched_free_count),
      .pool_empty           (pool_empty),
      .hold                 (hold),
      .sweep_start          (sweep_start),
      .sweep_done           (pool_sweep_done),
      .quiet                (pool_quiet)
  );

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
      .csr_blk_remap_valid       (csr_blk_remap_valid),
      .csr_blk_remap             (csr_blk_remap),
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
  // The chosen source stays selected until its request is taken, so the channel holds steady.
  logic ar_lock_q;
  logic ar_pblock_q;
  logic ar_pblock;
  logic ar_pblock_last_q;

  assign ar_pblock = ar_lock_q ? ar_pblock_q :
      (pblock_ar_valid && (!delta_ar_valid || !ar_pblock_last_q));
  assign blk_dram_ar_valid = ar_pblock ? pblock_ar_valid : delta_ar_valid;
  assign blk_dram_ar = ar_pblock ? pblock_ar : delta_ar;
  assign pblock_ar_ready = ar_pblock && blk_dram_ar_ready;
  assign delta_ar_ready = !ar_pblock && blk_dram_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_lock_q <= 1'b0;
      ar_pblock_q <= 1'b0;
      ar_pblock_last_q <= 1'b0;
    end else begin
      ar_lock_q   <= blk_dram_ar_valid && !blk_dram_ar_ready;
      ar_pblock_q <= ar_pblock;
      if (blk_dram_ar_valid && blk_dram_ar_ready) begin
        ar_pblock_last_q <= ar_pblock;
      end
    end
  end

  // FORMAT
  // The table is written in bursts of sixteen beats, four entries a beat, after the subunits have
  // gone quiet. Their sweeps run at the same time.
  logic [BEAT_W-1:0] format_beat_q;
  logic [BURST_W-1:0] format_burst_beat_q;
  logic [BURST_W-1:0] format_burst_last_q;
  logic [BEAT_W:0] format_beats_left;
  logic [23:0] format_bursts_q;
  logic [MM_DRAM_ADDR_W-1:0] format_address_q;
  logic format_aw_fire;
  logic format_w_fire;
  logic format_b;
  logic format_last_beat;
  logic format_last_burst_beat;
  logic all_quiet;
  logic all_swept;
  dram_a_t format_address;
  dram_w_t format_write;

  assign all_quiet = delta_quiet && pool_quiet && pblock_quiet;
  assign all_swept = delta_sweep_done && pool_sweep_done && pblock_sweep_done;
  assign hold = format_state_q != FORMAT_IDLE || !init_done_q;
  assign sweep_start = format_state_q == FORMAT_DRAIN && all_quiet;
  assign format_aw_fire = format_state_q == FORMAT_ADDRESS && blk_dram_aw_ready;
  assign format_w_fire = format_state_q == FORMAT_DATA && blk_dram_w_ready;
  assign format_b = dram_blk_b_valid && dram_blk_b.id == MM_DRAM_LID_W'(FORMAT_ID);
  assign format_last_beat = format_beat_q == BEAT_W'(BEATS - 1);
  assign format_last_burst_beat = format_burst_beat_q == format_burst_last_q;
  assign format_beats_left = (BEAT_W + 1)'(BEATS - 1) - (BEAT_W + 1)'(format_beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_state_q <= FORMAT_IDLE;
      format_beat_q <= '0;
      format_burst_beat_q <= '0;
      format_burst_last_q <= '0;
      format_address_q <= '0;
    end else begin
      unique case (format_state_q)
        FORMAT_IDLE: begin
          if (csr_blk_format && init_done_q) begin
            format_state_q <= FORMAT_DRAIN;
          end
        end
        FORMAT_DRAIN: begin
          if (all_quiet) begin
            format_state_q <= FORMAT_ADDRESS;
            format_address_q <= cfg.blk_base;
            format_beat_q <= '0;
            format_burst_beat_q <= '0;
            format_burst_last_q <= (BEATS >= BURST_BEATS) ? '1 : BURST_W'(BEATS - 1);
          end
        end
        FORMAT_ADDRESS: begin
          if (format_aw_fire) begin
            format_state_q <= FORMAT_DATA;
          end
        end
        FORMAT_DATA: begin
          if (format_w_fire) begin
            format_address_q <= format_address_q + (MM_DRAM_ADDR_W'(1) << LINE_BYTES_W);
            format_burst_beat_q <= format_burst_beat_q + 1'b1;
            if (!format_last_beat) begin
              format_beat_q <= format_beat_q + 1'b1;
            end
            if (format_last_burst_beat) begin
              format_burst_beat_q <= '0;
              if (format_last_beat) begin
                format_state_q <= FORMAT_WAIT;
              end else begin
                format_state_q <= FORMAT_ADDRESS;
                format_burst_last_q <= (format_beats_left > (BEAT_W + 1)'(BURST_BEATS)) ? '1 :
                    BURST_W'(format_beats_left - 1'b1);
              end
            end
          end
        end
        FORMAT_WAIT: begin
          if (format_bursts_q == '0 && all_swept) begin
            format_state_q <= FORMAT_IDLE;
          end
        end
        default: format_state_q <= FORMAT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_bursts_q <= '0;
    end else if (format_aw_fire != format_b) begin
      format_bursts_q <= format_aw_fire ? format_bursts_q + 1'b1 : format_bursts_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_csr_format_done <= 1'b0;
    end else begin
      blk_csr_format_done <= format_state_q == FORMAT_WAIT && format_bursts_q == '0 && all_swept;
    end
  end

  // Fresh entry: physical block = superblock, no spare, switch page 0, good, erase 0, valid 0
  assign format_address.id   = MM_DRAM_LID_W'(FORMAT_ID);
  assign format_address.addr = format_address_q;
  assign format_address.len  = 8'(format_burst_last_q);

  always_comb begin
    logic [MM_PBLOCK_W-1:0] physical;
    physical = MM_PBLOCK_W'((32'(format_beat_q) * ENTRIES_PER_BEAT) >> (DIE_W + PLANE_W));
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      format_write.data[e*64+:64] = {11'd0, 16'd0, 3'd0, 8'd0, 13'h1FFF, physical};
    end
    format_write.strb = '1;
    format_write.last = format_last_burst_beat;
  end

  // WRITE PORT
  // Format bursts and delta writes never overlap, because a format starts only when the deltas
  // are quiet.
  logic format_owns_write;

  assign format_owns_write = format_state_q == FORMAT_ADDRESS || format_state_q == FORMAT_DATA;
  assign blk_dram_aw_valid = format_owns_write ? format_state_q == FORMAT_ADDRESS : delta_aw_valid;
  assign blk_dram_aw = format_owns_write ? format_address : delta_aw;
  assign blk_dram_w_valid = format_owns_write ? format_state_q == FORMAT_DATA : delta_w_valid;
  assign blk_dram_w = format_owns_write ? format_write : delta_w;
  assign delta_aw_ready = !format_owns_write && blk_dram_aw_ready;
  assign delta_w_ready = !format_owns_write && blk_dram_w_ready;

  // INITIALIZATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (all_swept && format_state_q == FORMAT_IDLE) begin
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
