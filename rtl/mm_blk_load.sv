// Superblock table load after a rebuild, from the replayed states and the block table in DRAM.
module mm_blk_load
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    parameter int unsigned LOAD_ID = 33,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic        [MM_DRAM_ADDR_W-1:0] dir_base,
    input  logic        [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                             rebuild_blk_load,
    output logic                             blk_rebuild_load_done,
    output logic                             blk_rebuild_sb_read_valid,
    output sb_t                              blk_rebuild_sb_read,
    input  rebuild_sb_t                      rebuild_blk_sb_state,
    input  logic                             rebuild_blk_sb_erased,
    input  logic                             all_quiet,
    input  logic                             load_quiet,
    input  logic                             count_swept,
    input  logic                             pool_swept,
    output logic                             busy,
    output logic                             sweep_start,
    output logic                             sweep_load,
    output logic                             pool_load_valid,
    input  logic                             pool_load_ready,
    output logic        [          SB_W-1:0] pool_load_sb,
    output sb_info_t                         pool_load_info,
    output logic                             count_load_valid,
    input  logic                             count_load_ready,
    output logic        [          SB_W-1:0] count_load_sb,
    output logic                             count_load_closed,
    output stream_e                          count_load_stream,
    output logic        [    MM_ERASE_W-1:0] count_load_erase,
    output logic        [  MM_SBCOUNT_W-1:0] count_load_count,
    output logic                             remap_valid,
    input  logic                             remap_ready,
    output blk_remap_t                       remap,
    input  logic                             remap_idle,
    output logic                             factory_valid,
    output blk_spare_t                       factory,
    output logic                             summary_valid,
    output logic        [          SB_W-1:0] summary_sb,
    output logic                             ar_valid,
    input  logic                             ar_ready,
    output dram_a_t                          ar,
    input  logic                             r_valid,
    // Response codes are not checked, and the last flag follows from the burst length
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t                          r
    /* verilator lint_on UNUSEDSIGNAL */
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned ENTRIES_PER_BEAT = MM_DRAM_DATA_W / 64;
  localparam int unsigned SB_BEATS = DIES * PLANES / ENTRIES_PER_BEAT;  // lines per superblock
  localparam int unsigned SB_BEAT_W = (SB_BEATS > 1) ? $clog2(SB_BEATS) : 1;
  localparam int unsigned BEATS = SUPERBLOCKS * SB_BEATS;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned DIR_ENTRIES_PER_BEAT = MM_DRAM_DATA_W / 32;
  localparam int unsigned DIR_LINES = (MAP_PAGES + DIR_ENTRIES_PER_BEAT - 1) / DIR_ENTRIES_PER_BEAT;
  localparam int unsigned LINES_MAX = (DIR_LINES > BEATS) ? DIR_LINES : BEATS;
  localparam int unsigned BEAT_COUNT_W = $clog2(LINES_MAX + 1);
  localparam int unsigned LINE_BYTES_W = 5;
  localparam int unsigned PLANE_BITS = mm_log2(PLANES);
  localparam int unsigned DIE_BITS = mm_log2(DIES);
  localparam int unsigned PAGE_BITS = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned SLOT_BITS = MM_SLOT_W + PLANE_BITS + DIE_BITS + PAGE_BITS;
  localparam int unsigned DIR_ENTRY_W = $clog2(DIR_ENTRIES_PER_BEAT);
  localparam int unsigned DIR_PAGE_W = BEAT_COUNT_W + DIR_ENTRY_W;
  localparam int unsigned SPARE_LSB = 13;
  localparam int unsigned REMAPPED_BIT = 34;
  localparam int unsigned RETIRED_BIT = 36;
  localparam int unsigned ERASE_LSB = 37;
  localparam int unsigned VALID_LSB = 53;
  localparam int unsigned VALID_W = 11;
  localparam int unsigned LINE_SUM_W = VALID_W + 2;
  localparam int unsigned COUNT_W = MM_SBCOUNT_W;

  // READS
  // Bursts of 8 lines never cross a 4 KiB boundary, since the base is 4 KiB aligned. Each burst
  // reserves its beats in the buffer when it is issued.
  localparam int unsigned BURST_BEATS = 8;
  localparam int unsigned BUFFER_BEATS = 16;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned ENTRY_GAP = 3;  // cycles between spare reports, for the queue of mm_fail
  localparam pblock_t NO_SPARE = '1;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_DRAIN,
    LOAD_SWEEP,
    LOAD_DIR,
    LOAD_WALK,
    LOAD_FINISH
  } load_state_e;

  typedef struct packed {
    logic [SB_W-1:0] sb;
    rebuild_sb_t replayed;
    logic [MM_ERASE_W-1:0] erase;
    logic [COUNT_W-1:0] count;
    logic retired;  // some entry holds the retired bit
    logic map;  // a directory entry names a slot of the superblock
    logic erased;  // every block read erased, and neither the replay nor the scan names it
  } record_t;

  load_state_e load_state_q;
  logic [BEAT_COUNT_W-1:0] read_beat_q;
  logic [BEAT_COUNT_W-1:0] walk_beat_q;
  logic [BUFFER_COUNT_W-1:0] reserved_q;
  logic [BEAT_COUNT_W-1:0] beats_left;
  logic [3:0] burst_beats;
  logic ar_fire;
  logic buffer_valid;
  logic buffer_pop;
  logic [MM_DRAM_DATA_W-1:0] buffer_head;
  // verilator lint_off UNUSEDSIGNAL
  logic buffer_ready;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  logic buffer_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  logic reading;
  logic dir_reading;
  logic dir_pop;
  logic dir_done;
  logic [BEAT_COUNT_W-1:0] lines_total;

  assign dir_reading = load_state_q == LOAD_DIR;
  assign reading = dir_reading || load_state_q == LOAD_WALK;
  assign lines_total = dir_reading ? BEAT_COUNT_W'(DIR_LINES) : BEAT_COUNT_W'(BEATS);
  assign beats_left = lines_total - read_beat_q;
  assign burst_beats = (beats_left >= BEAT_COUNT_W'(BURST_BEATS)) ? 4'(BURST_BEATS) :
      4'(beats_left);
  assign ar_valid = reading && beats_left != '0 && 32'(reserved_q) + BURST_BEATS <= BUFFER_BEATS;
  assign ar_fire = ar_valid && ar_ready;
  assign ar.id = MM_DRAM_LID_W'(LOAD_ID);
  assign ar.addr = (dir_reading ? dir_base : blk_base) +
      (MM_DRAM_ADDR_W'(read_beat_q) << LINE_BYTES_W);
  assign ar.len = 8'(burst_beats - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q <= '0;
      reserved_q  <= '0;
    end else begin
      if (load_state_q == LOAD_SWEEP || dir_done) begin
        read_beat_q <= '0;
      end else if (ar_fire) begin
        read_beat_q <= read_beat_q + BEAT_COUNT_W'(burst_beats);
      end
      if (ar_fire || buffer_pop || dir_pop) begin
        reserved_q <= reserved_q + (ar_fire ? BUFFER_COUNT_W'(burst_beats) : '0) -
            BUFFER_COUNT_W'(buffer_pop || dir_pop);
      end
    end
  end

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (r_valid && r.id == MM_DRAM_LID_W'(LOAD_ID)),
      .in_ready   (buffer_ready),
      .in_data    (r.data),
      .out_valid  (buffer_valid),
      .out_ready  (buffer_pop || dir_pop),
      .out_data   (buffer_head),
      .count      (buffer_count),
      .almost_full(buffer_almost_full)
  );

  // DIRECTORY WALK
  // The directory is read before the block table, and every superblock that an entry names is
  // marked as a map superblock. Each line takes one cycle per entry.
  logic dir_line_valid_q;
  logic [MM_DRAM_DATA_W-1:0] dir_line_q;
  logic [DIR_ENTRY_W-1:0] dir_entry_q;
  logic [BEAT_COUNT_W-1:0] dir_popped_q;
  logic [DIR_PAGE_W-1:0] dir_page;
  ppa_t dir_ppa;
  logic [SB_W-1:0] dir_sb;
  logic dir_named;
  logic dir_line_last;
  logic map_clearing_q;
  logic [SB_W-1:0] map_clear_q;
  logic map_write;
  logic [SB_W-1:0] map_write_sb;
  logic map_read_data;

  assign dir_line_last = dir_entry_q == DIR_ENTRY_W'(DIR_ENTRIES_PER_BEAT - 1);
  assign dir_pop = dir_reading && buffer_valid && (!dir_line_valid_q || dir_line_last);
  assign dir_done = dir_reading && !dir_line_valid_q && dir_popped_q == BEAT_COUNT_W'(DIR_LINES);
  assign dir_page = {dir_popped_q - 1'b1, dir_entry_q};
  assign dir_ppa = ppa_t'(dir_line_q[32'(dir_entry_q)*32+:MM_PPA_W]);
  assign dir_sb = SB_W'(32'(dir_ppa) >> SLOT_BITS);
  assign dir_named = dir_line_valid_q && 32'(dir_page) < MAP_PAGES &&
      dir_ppa != MM_PPA_UNMAPPED && dir_ppa != MM_PPA_UNC && (32'(dir_ppa) >> SLOT_BITS) < SUPERBLOCKS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_line_valid_q <= 1'b0;
      dir_entry_q <= '0;
      dir_popped_q <= '0;
    end else if (load_state_q == LOAD_SWEEP) begin
      dir_line_valid_q <= 1'b0;
      dir_entry_q <= '0;
      dir_popped_q <= '0;
    end else begin
      if (dir_pop) begin
        dir_line_valid_q <= 1'b1;
        dir_popped_q <= dir_popped_q + 1'b1;
      end else if (dir_line_last) begin
        dir_line_valid_q <= 1'b0;
      end
      if (dir_line_valid_q) begin
        dir_entry_q <= dir_entry_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dir_pop) begin
      dir_line_q <= buffer_head;
    end
  end

  // The marks are cleared during the sweep, one superblock per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_clearing_q <= 1'b0;
      map_clear_q <= '0;
    end else if (sweep_start) begin
      map_clearing_q <= 1'b1;
      map_clear_q <= '0;
    end else if (map_clearing_q) begin
      map_clear_q <= map_clear_q + 1'b1;
      if (map_clear_q == SB_W'(SUPERBLOCKS - 1)) begin
        map_clearing_q <= 1'b0;
      end
    end
  end

  assign map_write = map_clearing_q || dir_named;
  assign map_write_sb = map_clearing_q ? map_clear_q : dir_sb;

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(1)
  ) u_maps (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (blk_rebuild_sb_read_valid),
      .rd_addr(SB_W'(blk_rebuild_sb_read)),
      .rd_data(map_read_data),
      .wr_en  (map_write),
      .wr_addr(map_write_sb),
      .wr_data(!map_clearing_q)
  );

  // LINE SUMS
  // A line is taken only while the record queue has room for it and the two records ahead of it.
  logic [RECORD_COUNT_W-1:0] record_count;
  logic [SB_BEAT_W-1:0] line_in_sb;
  logic walk_first;
  logic walk_last;
  logic [LINE_SUM_W-1:0] line_sum;
  logic walk_end;

  logic [ENTRIES_PER_BEAT-1:0] entry_mask_q;

  assign walk_end = walk_beat_q == BEAT_COUNT_W'(BEATS);
  assign buffer_pop = load_state_q == LOAD_WALK && buffer_valid &&
      32'(record_count) + 2 < RECORD_DEPTH && entry_mask_q == '0;
  assign line_in_sb = SB_BEAT_W'(32'(walk_beat_q) & (SB_BEATS - 1));
  assign walk_first = line_in_sb == '0;
  assign walk_last = line_in_sb == SB_BEAT_W'(SB_BEATS - 1);

  always_comb begin
    line_sum = '0;
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      line_sum = line_sum + LINE_SUM_W'(buffer_head[e*64+VALID_LSB+:VALID_W]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_beat_q <= '0;
    end else if (load_state_q == LOAD_SWEEP) begin
      walk_beat_q <= '0;
    end else if (buffer_pop) begin
      walk_beat_q <= walk_beat_q + 1'b1;
    end
  end

  // REMAPPED ENTRIES
  // Every remapped entry sets its bit in the remap bitmap and reports its spare to mm_fail, so
  // that run-time fails go on after the highest spare in the table. The walk waits while the
  // entries of a line are sent.
  logic [MM_DRAM_DATA_W-1:0] entry_line_q;
  logic [BEAT_COUNT_W-1:0] entry_beat_q;
  logic [$clog2(ENTRY_GAP+1)-1:0] entry_gap_q;
  logic [1:0] entry_lane;
  logic entry_send;
  logic [SB_W+DIE_BITS+PLANE_BITS-1:0] entry_block;
  pblock_t entry_spare;

  always_comb begin
    entry_lane = '0;
    for (int lane = ENTRIES_PER_BEAT - 1; lane >= 0; lane--) begin
      if (entry_mask_q[lane]) begin
        entry_lane = 2'(lane);
      end
    end
  end

  assign entry_block = $bits(entry_block)'({entry_beat_q, entry_lane});
  assign entry_spare = entry_line_q[32'(entry_lane)*64+SPARE_LSB+:MM_PBLOCK_W];
  assign remap_valid = entry_mask_q != '0 && entry_gap_q == '0;
  assign entry_send  = remap_valid && remap_ready;

  always_comb begin
    remap = '0;
    remap.sb = sb_t'(32'(entry_block) >> (DIE_BITS + PLANE_BITS));
    remap.die = die_t'((32'(entry_block) >> PLANE_BITS) & (DIES - 1));
    remap.plane = MM_PLANE_W'(32'(entry_block) & (PLANES - 1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_mask_q  <= '0;
      entry_gap_q   <= '0;
      factory_valid <= 1'b0;
    end else begin
      factory_valid <= entry_send && entry_spare != NO_SPARE;
      if (buffer_pop) begin
        for (int lane = 0; lane < ENTRIES_PER_BEAT; lane++) begin
          entry_mask_q[lane] <= buffer_head[lane*64+REMAPPED_BIT];
        end
      end else if (entry_send) begin
        entry_mask_q[entry_lane] <= 1'b0;
      end
      if (entry_send) begin
        entry_gap_q <= $bits(entry_gap_q)'(ENTRY_GAP - 1);
      end else if (entry_gap_q != '0) begin
        entry_gap_q <= entry_gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      entry_line_q <= buffer_head;
      entry_beat_q <= walk_beat_q;
    end
    if (entry_send) begin
      factory <= '{die: remap.die, plane: remap.plane, spare: entry_spare};
    end
  end

  // The replayed state is read with the first line of a superblock and returns one cycle later
  assign blk_rebuild_sb_read_valid = buffer_pop && walk_first;
  assign blk_rebuild_sb_read = sb_t'(32'(walk_beat_q) >> $clog2(SB_BEATS));

  // SUPERBLOCK SUMS
  logic line_valid_q;
  logic line_first_q;
  logic line_last_q;
  logic [LINE_SUM_W-1:0] line_sum_q;
  logic [SB_W-1:0] line_sb_q;
  logic [MM_ERASE_W-1:0] line_erase_q;
  logic line_retired_q;
  logic record_valid_q;
  record_t record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q   <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      line_valid_q   <= buffer_pop;
      record_valid_q <= line_valid_q && line_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      line_first_q <= walk_first;
      line_last_q <= walk_last;
      line_sum_q <= line_sum;
      line_sb_q <= SB_W'(blk_rebuild_sb_read);
      line_erase_q <= buffer_head[ERASE_LSB+:MM_ERASE_W];
      line_retired_q <= 1'b0;
      for (int lane = 0; lane < ENTRIES_PER_BEAT; lane++) begin
        if (buffer_head[lane*64+RETIRED_BIT]) begin
          line_retired_q <= 1'b1;
        end
      end
    end
    if (line_valid_q) begin
      record_q.count   <= (line_first_q ? '0 : record_q.count) + COUNT_W'(line_sum_q);
      record_q.retired <= (!line_first_q && record_q.retired) || line_retired_q;
      if (line_first_q) begin
        record_q.sb <= line_sb_q;
        record_q.replayed <= rebuild_blk_sb_state;
        record_q.erased <= rebuild_blk_sb_erased;
        record_q.map <= map_read_data;
        record_q.erase <= line_erase_q;
      end
    end
  end

  // RECORDS
  logic record_out_valid;
  logic record_pop;
  record_t record_out;
  logic pool_sent_q;
  logic count_sent_q;
  logic load_closed;
  logic load_retired;
  logic load_image;
  stream_e load_stream;
  // verilator lint_off UNUSEDSIGNAL
  logic record_ready;
  logic record_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  mm_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (record_valid_q),
      .in_ready   (record_ready),
      .in_data    (record_q),
      .out_valid  (record_out_valid),
      .out_ready  (record_pop),
      .out_data   (record_out),
      .count      (record_count),
      .almost_full(record_almost_full)
  );

  // STATE RULES
  // A superblock that the replay does not name is free only when every one of its blocks read
  // erased at page 0 and no entry counts a valid slot in it. Otherwise it may hold pages even with
  // no valid slot, so it is loaded as closed and GC erases it before it is used again. An open one
  // is loaded as closed, because its write point was lost at the cut. So is one whose erase had
  // started, since the erase may not have finished. The superblock of the root's image is held
  // open until mm_ckpt releases it.
  always_comb begin
    load_closed  = 1'b0;
    load_retired = 1'b0;
    load_image   = 1'b0;
    load_stream  = STREAM_HOT;
    if (record_out.replayed.image) begin
      load_image = 1'b1;
    end else begin
      unique case (record_out.replayed.state)
        RB_SB_FREE: load_retired = record_out.retired;
        RB_SB_OPEN, RB_SB_CLOSED, RB_SB_ERASING: begin
          load_closed = 1'b1;
          load_stream = record_out.replayed.ckpt ? STREAM_HOT : record_out.replayed.stream;
        end
        RB_SB_RETIRED: load_retired = 1'b1;
        default: begin
          load_retired = !record_out.replayed.scan && record_out.retired && record_out.count == '0;
          load_closed  = !load_retired && !(record_out.erased && record_out.count == '0);
          load_stream  = record_out.map ? STREAM_MAP : STREAM_HOT;
        end
      endcase
    end
  end

  // A superblock open at the cut never had its summary programmed, so GC takes it from tokens
  assign summary_valid = record_pop && !record_out.replayed.image &&
      ((record_out.replayed.state == RB_SB_OPEN && !record_out.replayed.ckpt) ||
       (record_out.replayed.state == RB_SB_NONE && record_out.replayed.scan));
  assign summary_sb = record_out.sb;

  assign pool_load_valid = record_out_valid && !pool_sent_q;
  assign pool_load_sb = record_out.sb;
  always_comb begin
    pool_load_info.state = SB_FREE;
    if (load_closed) begin
      pool_load_info.state = SB_CLOSED;
    end else if (load_retired) begin
      pool_load_info.state = SB_VICTIM;
    end else if (load_image) begin
      pool_load_info.state = SB_OPEN;
    end
    pool_load_info.stream = load_stream;
    pool_load_info.erase  = record_out.erase;
  end

  assign count_load_valid = record_out_valid && !count_sent_q;
  assign count_load_sb = record_out.sb;
  assign count_load_closed = load_closed;
  assign count_load_stream = load_stream;
  assign count_load_erase = record_out.erase;
  assign count_load_count = record_out.count;

  assign record_pop = record_out_valid && (pool_sent_q || pool_load_ready) &&
      (count_sent_q || count_load_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_sent_q  <= 1'b0;
      count_sent_q <= 1'b0;
    end else if (record_pop) begin
      pool_sent_q  <= 1'b0;
      count_sent_q <= 1'b0;
    end else begin
      pool_sent_q  <= pool_sent_q || (pool_load_valid && pool_load_ready);
      count_sent_q <= count_sent_q || (count_load_valid && count_load_ready);
    end
  end

  // SEQUENCE
  logic finished;

  assign finished = load_state_q == LOAD_FINISH && !record_out_valid && !record_valid_q &&
      !line_valid_q && load_quiet && entry_mask_q == '0 && !factory_valid && remap_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_IDLE;
    end else begin
      unique case (load_state_q)
        LOAD_IDLE: begin
          if (rebuild_blk_load) begin
            load_state_q <= LOAD_DRAIN;
          end
        end
        LOAD_DRAIN: begin
          if (all_quiet) begin
            load_state_q <= LOAD_SWEEP;
          end
        end
        LOAD_SWEEP: begin
          if (!sweep_start && count_swept && pool_swept && load_quiet && !map_clearing_q) begin
            load_state_q <= LOAD_DIR;
          end
        end
        LOAD_DIR: begin
          if (dir_done) begin
            load_state_q <= LOAD_WALK;
          end
        end
        LOAD_WALK: begin
          if (walk_end) begin
            load_state_q <= LOAD_FINISH;
          end
        end
        LOAD_FINISH: begin
          if (finished) begin
            load_state_q <= LOAD_IDLE;
          end
        end
        default: load_state_q <= LOAD_IDLE;
      endcase
    end
  end

  // The sweeps start in the first cycle of the sweep state
  logic sweep_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_started_q <= 1'b0;
    end else begin
      sweep_started_q <= load_state_q == LOAD_SWEEP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_rebuild_load_done <= 1'b0;
    end else begin
      blk_rebuild_load_done <= finished;
    end
  end

  assign sweep_start = load_state_q == LOAD_SWEEP && !sweep_started_q;
  assign sweep_load = load_state_q != LOAD_IDLE;
  assign busy = load_state_q != LOAD_IDLE;

endmodule
