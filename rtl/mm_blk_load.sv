// Superblock table load after a rebuild, from the replayed states and the block table in DRAM.
module mm_blk_load
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOAD_ID = 33,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic        [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                             rebuild_blk_load,
    output logic                             blk_rebuild_load_done,
    output logic                             blk_rebuild_sb_read_valid,
    output sb_t                              blk_rebuild_sb_read,
    input  rebuild_sb_t                      rebuild_blk_sb_state,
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
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned LINE_BYTES_W = 5;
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

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_DRAIN,
    LOAD_SWEEP,
    LOAD_WALK,
    LOAD_FINISH
  } load_state_e;

  typedef struct packed {
    logic [SB_W-1:0] sb;
    rebuild_sb_t replayed;
    logic [MM_ERASE_W-1:0] erase;
    logic [COUNT_W-1:0] count;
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

  assign beats_left = BEAT_COUNT_W'(BEATS) - read_beat_q;
  assign burst_beats = (beats_left >= BEAT_COUNT_W'(BURST_BEATS)) ? 4'(BURST_BEATS) :
      4'(beats_left);
  assign ar_valid = load_state_q == LOAD_WALK && beats_left != '0 &&
      32'(reserved_q) + BURST_BEATS <= BUFFER_BEATS;
  assign ar_fire = ar_valid && ar_ready;
  assign ar.id = MM_DRAM_LID_W'(LOAD_ID);
  assign ar.addr = blk_base + (MM_DRAM_ADDR_W'(read_beat_q) << LINE_BYTES_W);
  assign ar.len = 8'(burst_beats - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q <= '0;
      reserved_q  <= '0;
    end else begin
      if (load_state_q == LOAD_SWEEP) begin
        read_beat_q <= '0;
      end else if (ar_fire) begin
        read_beat_q <= read_beat_q + BEAT_COUNT_W'(burst_beats);
      end
      if (ar_fire || buffer_pop) begin
        reserved_q <= reserved_q + (ar_fire ? BUFFER_COUNT_W'(burst_beats) : '0) -
            BUFFER_COUNT_W'(buffer_pop);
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
      .out_ready  (buffer_pop),
      .out_data   (buffer_head),
      .count      (buffer_count),
      .almost_full(buffer_almost_full)
  );

  // LINE SUMS
  // A line is taken only while the record queue has room for it and the two records ahead of it.
  logic [RECORD_COUNT_W-1:0] record_count;
  logic [SB_BEAT_W-1:0] line_in_sb;
  logic walk_first;
  logic walk_last;
  logic [LINE_SUM_W-1:0] line_sum;
  logic walk_end;

  assign walk_end = walk_beat_q == BEAT_COUNT_W'(BEATS);
  assign buffer_pop = load_state_q == LOAD_WALK && buffer_valid &&
      32'(record_count) + 2 < RECORD_DEPTH;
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
    end
    if (line_valid_q) begin
      record_q.count <= (line_first_q ? '0 : record_q.count) + COUNT_W'(line_sum_q);
      if (line_first_q) begin
        record_q.sb <= line_sb_q;
        record_q.replayed <= rebuild_blk_sb_state;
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
  logic load_free;
  logic load_closed;
  logic load_retired;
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

  // A superblock with no event in the replay is free when none of its slots is valid. An open one
  // is loaded as closed, because its write point was lost at the cut.
  always_comb begin
    load_free = 1'b0;
    load_closed = 1'b0;
    load_retired = 1'b0;
    load_stream = record_out.replayed.stream;
    unique case (record_out.replayed.state)
      RB_SB_FREE: load_free = 1'b1;
      RB_SB_OPEN, RB_SB_CLOSED: load_closed = 1'b1;
      RB_SB_RETIRED: load_retired = 1'b1;
      default: begin
        load_free   = record_out.count == '0;
        load_closed = record_out.count != '0;
        load_stream = STREAM_HOT;
      end
    endcase
  end

  assign pool_load_valid = record_out_valid && !pool_sent_q;
  assign pool_load_sb = record_out.sb;
  always_comb begin
    pool_load_info.state = SB_FREE;
    if (load_closed) begin
      pool_load_info.state = SB_CLOSED;
    end else if (load_retired) begin
      pool_load_info.state = SB_VICTIM;
    end
    pool_load_info.stream = load_free ? STREAM_HOT : load_stream;
    pool_load_info.erase  = record_out.erase;
  end

  assign count_load_valid = record_out_valid && !count_sent_q;
  assign count_load_sb = record_out.sb;
  assign count_load_closed = load_closed;
  assign count_load_stream = load_free ? STREAM_HOT : load_stream;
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
      !line_valid_q && load_quiet;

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
          if (!sweep_start && count_swept && pool_swept && load_quiet) begin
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
