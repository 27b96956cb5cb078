// Superblock states, the free pool in erase-count buckets, the two reserves and the takes.
module mm_blk_pool
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned REBUILD_FLOOR = 3,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic      [     MM_SB_W:0] free_critical,
    input  logic                       rebuild,
    input  logic                       format_waiting,  // format written and not yet released
    input  logic                       alloc_blk_take_valid,
    output logic                       alloc_blk_take_ready,
    input  stream_e                    alloc_blk_take,
    output logic                       blk_alloc_grant_valid,
    output sb_grant_t                  blk_alloc_grant,
    input  logic                       alloc_blk_close_valid,
    input  sb_t                        alloc_blk_close,
    output logic                       close_op_valid,
    input  logic                       close_op_ready,
    output logic      [      SB_W-1:0] close_op_sb,
    output stream_e                    close_op_stream,
    output logic      [MM_ERASE_W-1:0] close_op_erase,
    input  logic                       mark_valid,
    input  logic      [      SB_W-1:0] mark_sb,
    output logic                       mark_busy,
    input  logic                       release_valid,
    output logic                       release_ready,
    input  logic      [      SB_W-1:0] release_sb,
    output logic      [     MM_SB_W:0] free_count,
    output logic                       free_any,
    output logic      [MM_ERASE_W-1:0] free_max,
    output logic                       map_reserve_open,
    input  logic                       ckpt_take_valid,
    output logic                       ckpt_take_ready,
    output logic                       ckpt_grant_valid,
    output logic      [      SB_W-1:0] ckpt_grant_sb,
    input  logic                       ckpt_release_valid,
    output logic                       ckpt_release_ready,
    input  sb_t                        ckpt_release_sb,
    output logic                       ckpt_victim_valid,
    input  logic                       ckpt_victim_ready,
    output logic      [      SB_W-1:0] ckpt_victim_sb,
    output logic      [MM_ERASE_W-1:0] ckpt_victim_erase,
    output logic                       pool_empty,
    input  logic                       hold,
    input  logic                       sweep_keep,
    input  logic                       retired_write,
    input  logic      [      SB_W-1:0] retired_write_sb,
    input  logic                       retired_write_bit,
    input  logic                       sweep_start,
    output logic                       sweep_done,
    input  logic                       sweep_load,
    input  logic                       load_valid,
    output logic                       load_ready,
    input  logic      [      SB_W-1:0] load_sb,
    input  sb_info_t                   load_info,
    output logic                       quiet
);


  localparam int unsigned BUCKETS = 64;  // erase counts of free superblocks
  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned CLOSE_DEPTH = 4;
  localparam int unsigned STREAMS = 4;

  typedef logic [SB_W-1:0] index_t;

  typedef enum logic [4:0] {
    POOL_SWEEP,
    POOL_IDLE,
    POOL_FIND,
    POOL_HEAD,
    POOL_READ,
    POOL_WRITE,
    POOL_CLOSE_READ,
    POOL_CLOSE_WRITE,
    POOL_CLOSE_SEND,
    POOL_MARK_READ,
    POOL_MARK_WRITE,
    POOL_FREE_READ,
    POOL_FREE_ADD,
    POOL_FREE_PLACE,
    POOL_FREE_ENDS,
    POOL_FREE_WRITE,
    POOL_LOAD_WRITE
  } pool_state_e;

  // Why the current pop was started
  typedef enum logic [1:0] {
    POP_GC_RESERVE,
    POP_MAP_RESERVE,
    POP_GRANT,
    POP_CKPT
  } pop_reason_e;

  pool_state_e state_q;
  index_t sweep_index_q;
  logic sweep_last;
  logic [MM_SB_W:0] free_count_q;  // the whole pool, floor included

  logic reserve_valid_q[2];  // 0 GC, 1 map
  index_t reserve_sb_q[2];
  logic [MM_ERASE_W-1:0] reserve_erase_q[2];
  logic map_reserve_open_q;

  logic [STREAMS-1:0] take_pending_q;
  logic [1:0] episode_q;
  logic host_turn_cold_q;

  pop_reason_e pop_reason_q;
  stream_e pop_stream_q;
  logic [BUCKET_W-1:0] pop_bucket_q;
  index_t pop_sb_q;
  index_t pop_tail_q;

  logic mark_pending_q;
  index_t mark_sb_q;
  logic ckpt_pending_q;
  logic ckpt_mark_pending_q;
  logic mark_ckpt_q;  // the mark in progress is a released checkpoint superblock
  index_t ckpt_mark_sb_q;
  logic ckpt_victim_valid_q;
  index_t mark_addr;
  logic release_pending_q;
  index_t release_sb_q;
  logic [MM_ERASE_W-1:0] release_erase_q;
  logic [BUCKET_W-1:0] release_bucket_q;
  logic release_base_q;
  logic load_free_q;  // the free-list steps place a loaded superblock
  index_t load_sb_q;
  sb_info_t load_info_q;

  // Open primitive outputs and checker flags, watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic close_fifo_ready;
  logic [$clog2(CLOSE_DEPTH+1)-1:0] close_fifo_count;
  logic close_almost_full;
  logic close_not_open;
  logic close_out_of_range;
  logic mark_not_closed;
  logic release_not_victim;
  logic ckpt_out_of_range;
  // verilator lint_on UNUSEDSIGNAL

  // RETIRED SUPERBLOCKS
  // A format that keeps grown bad blocks writes one bit per superblock before the sweep, and the
  // sweep leaves the retired ones out of the free list. The bit of the next index is read one
  // cycle ahead.
  logic retired_read;
  index_t retired_read_sb;
  logic retired_bit;
  logic sweep_retired;
  logic sweep_free_seen_q;
  index_t sweep_first_q;
  index_t sweep_last_free_q;
  logic [MM_SB_W:0] sweep_free_count_q;

  assign retired_read = sweep_start || state_q == POOL_SWEEP;
  assign retired_read_sb = sweep_start ? '0 : sweep_index_q + 1'b1;
  assign sweep_retired = (sweep_keep && retired_bit) || sweep_load;

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(1)
  ) u_retired (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (retired_read),
      .rd_addr(retired_read_sb),
      .rd_data(retired_bit),
      .wr_en  (retired_write),
      .wr_addr(retired_write_sb),
      .wr_data(retired_write_bit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_free_seen_q  <= 1'b0;
      sweep_free_count_q <= '0;
    end else if (sweep_start) begin
      sweep_free_seen_q  <= 1'b0;
      sweep_free_count_q <= '0;
    end else if (state_q == POOL_SWEEP && !sweep_retired) begin
      sweep_free_seen_q  <= 1'b1;
      sweep_free_count_q <= sweep_free_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == POOL_SWEEP && !sweep_retired) begin
      if (!sweep_free_seen_q) begin
        sweep_first_q <= sweep_index_q;
      end
      sweep_last_free_q <= sweep_index_q;
    end
  end

  // CLOSE QUEUE
  logic close_valid;
  sb_t  close_sb;
  logic close_pop;

  mm_fifo #(
      .WIDTH($bits(sb_t)),
      .DEPTH(CLOSE_DEPTH)
  ) u_close_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (alloc_blk_close_valid),
      .in_ready   (close_fifo_ready),
      .in_data    (alloc_blk_close),
      .out_valid  (close_valid),
      .out_ready  (close_pop),
      .out_data   (close_sb),
      .count      (close_fifo_count),
      .almost_full(close_almost_full)
  );

  // ERASE-COUNT BUCKETS
  // Host and map streams take from the lowest bucket and the GC stream from the highest.
  logic wear_clear;
  logic [BUCKET_W-1:0] place_bucket;
  logic place_base;
  logic fill_valid;
  logic empty_valid;
  logic head_valid;
  logic [BUCKET_W-1:0] head_bucket;
  index_t head_sb;
  logic tail_valid;
  logic [BUCKET_W-1:0] tail_bucket;
  index_t tail_sb;
  logic lookup_valid;
  logic [BUCKET_W-1:0] lookup_bucket;
  index_t lookup_head;
  index_t lookup_tail;
  logic [BUCKETS-1:0] bucket_nonempty;
  logic bucket_any;
  logic [BUCKET_W-1:0] lowest_bucket;
  logic [BUCKET_W-1:0] highest_bucket;
  // verilator lint_off UNUSEDSIGNAL
  logic [MM_ERASE_W-1:0] lowest_erase;
  // verilator lint_on UNUSEDSIGNAL

  mm_blk_wear #(
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_wear (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (wear_clear),
      .place_erase   (release_erase_q),
      .place_bucket  (place_bucket),
      .place_base    (place_base),
      .fill_valid    (fill_valid),
      .fill_bucket   (state_q == POOL_SWEEP ? '0 : release_bucket_q),
      .fill_erase    (state_q == POOL_SWEEP ? '0 : release_erase_q),
      .fill_base     (state_q == POOL_SWEEP || release_base_q),
      .empty_valid   (empty_valid),
      .empty_bucket  (pop_bucket_q),
      .head_valid    (head_valid),
      .head_bucket   (head_bucket),
      .head_sb       (head_sb),
      .tail_valid    (tail_valid),
      .tail_bucket   (tail_bucket),
      .tail_sb       (tail_sb),
      .lookup_valid  (lookup_valid),
      .lookup_bucket (lookup_bucket),
      .lookup_head   (lookup_head),
      .lookup_tail   (lookup_tail),
      .nonempty      (bucket_nonempty),
      .any           (bucket_any),
      .lowest_bucket (lowest_bucket),
      .lowest_erase  (lowest_erase),
      .highest_bucket(highest_bucket),
      .highest_erase (free_max)
  );

  // REBUILD FLOOR
  // The floor is the lowest part of the pool. Once complete it is held for the map stream of a
  // rebuild, and nothing else takes it. After a rebuild has drawn it, the reserves are refilled
  // from what is left and from the next erases, and the floor only after them, so that GC keeps
  // its reserve.
  localparam logic [MM_SB_W:0] FLOOR = (MM_SB_W + 1)'(REBUILD_FLOOR);

  logic floor_held_q;
  logic floor_complete;
  logic floor_held;
  logic [MM_SB_W:0] take_level;
  logic [MM_SB_W:0] usable_count;

  assign floor_complete = free_count_q >= FLOOR && reserve_valid_q[0] && reserve_valid_q[1];
  assign floor_held = floor_complete || (floor_held_q && free_count_q >= FLOOR);
  assign take_level = (floor_held && !format_waiting) ? FLOOR : '0;
  assign usable_count = (free_count_q > FLOOR) ? free_count_q - FLOOR : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_held_q <= 1'b0;
    end else if (sweep_start || state_q == POOL_SWEEP) begin
      floor_held_q <= 1'b0;
    end else begin
      floor_held_q <= floor_held;
    end
  end

  // TAKES
  logic take_accept;
  logic pool_available;
  logic rebuild_available;
  logic host_allowed;
  logic serve_gc;
  logic serve_map;
  logic serve_host;
  logic serve_ckpt;
  stream_e host_stream;
  logic refill_gc;
  logic refill_map;
  logic start_close;
  logic start_mark;
  logic start_release;
  logic start_load;
  logic start_pop;
  logic grant_reserve;
  logic reserve_slot;
  logic grant_now;

  assign take_accept = alloc_blk_take_valid && alloc_blk_take_ready;
  assign alloc_blk_take_ready = state_q != POOL_SWEEP && !hold && !take_pending_q[alloc_blk_take];
  assign pool_available = free_count_q > take_level;
  assign rebuild_available = rebuild && free_count_q != '0;
  assign host_allowed = format_waiting ? free_count_q != '0 : usable_count > free_critical;

  assign host_stream = (take_pending_q[STREAM_COLD] &&
      (host_turn_cold_q || !take_pending_q[STREAM_HOT])) ? STREAM_COLD : STREAM_HOT;

  // Priority: closes, victim marks, erased superblocks, loads, reserve refills (GC first), GC and
  // map takes, then host takes
  always_comb begin
    start_close = 1'b0;
    start_mark = 1'b0;
    start_release = 1'b0;
    start_load = 1'b0;
    refill_gc = 1'b0;
    refill_map = 1'b0;
    serve_gc = 1'b0;
    serve_map = 1'b0;
    serve_host = 1'b0;
    serve_ckpt = 1'b0;
    if (state_q == POOL_IDLE) begin
      if (close_valid) begin
        start_close = 1'b1;
      end else if (mark_pending_q || ckpt_mark_pending_q) begin
        start_mark = 1'b1;
      end else if (release_pending_q) begin
        start_release = 1'b1;
      end else if (load_valid) begin
        start_load = 1'b1;
      end else if (!reserve_valid_q[0] && pool_available) begin
        refill_gc = 1'b1;
      end else if (!reserve_valid_q[1] && pool_available) begin
        refill_map = 1'b1;
      end else if (take_pending_q[STREAM_GC] && (reserve_valid_q[0] || pool_available)) begin
        serve_gc = 1'b1;
      end else if (take_pending_q[STREAM_MAP] &&
                   (reserve_valid_q[1] || pool_available || rebuild_available)) begin
        serve_map = 1'b1;
      end else if (ckpt_pending_q && pool_available) begin
        // A checkpoint superblock bypasses the critical watermark, since the root that frees the
        // journal waits for its image
        serve_ckpt = 1'b1;
      end else if ((take_pending_q[STREAM_HOT] || take_pending_q[STREAM_COLD]) && host_allowed)
      begin
        serve_host = 1'b1;
      end
    end
  end

  assign reserve_slot = serve_map;
  assign grant_reserve = (serve_gc && reserve_valid_q[0]) || (serve_map && reserve_valid_q[1]);
  assign start_pop = refill_gc || refill_map || ((serve_gc || serve_map) && !grant_reserve) ||
      serve_host || serve_ckpt;

  // STATE WORDS AND NEXT POINTERS
  logic info_en;
  logic info_we;
  index_t info_addr;
  sb_info_t info_wr_data;
  sb_info_t info_rd_data;
  logic next_en;
  logic next_we;
  index_t next_addr;
  index_t next_wr_data;
  index_t next_rd_data;
  stream_e close_stream_q;
  logic [MM_ERASE_W-1:0] close_erase_q;
  index_t close_sb_q;

  mm_ram_1p #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH($bits(sb_info_t))
  ) u_info_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (info_en),
      .we     (info_we),
      .addr   (info_addr),
      .wr_data(info_wr_data),
      .rd_data(info_rd_data)
  );

  mm_ram_1p #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(SB_W)
  ) u_next_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (next_en),
      .we     (next_we),
      .addr   (next_addr),
      .wr_data(next_wr_data),
      .rd_data(next_rd_data)
  );

  always_comb begin
    info_en = 1'b0;
    info_we = 1'b0;
    info_addr = '0;
    info_wr_data = '0;
    next_en = 1'b0;
    next_we = 1'b0;
    next_addr = '0;
    next_wr_data = '0;
    unique case (state_q)
      // A retired superblock is left as a victim that never returns
      POOL_SWEEP: begin
        info_en = 1'b1;
        info_we = 1'b1;
        info_addr = sweep_index_q;
        info_wr_data = '{
            state: sweep_retired ? SB_VICTIM : SB_FREE,
            stream: STREAM_HOT,
            erase: '0
        };
        next_en = sweep_free_seen_q && !sweep_retired;
        next_we = 1'b1;
        next_addr = sweep_last_free_q;
        next_wr_data = sweep_index_q;
      end
      POOL_IDLE: begin
        if (grant_reserve) begin
          info_en = 1'b1;
          info_we = 1'b1;
          info_addr = reserve_sb_q[reserve_slot];
          info_wr_data = '{
              state: SB_OPEN,
              stream: serve_gc ? STREAM_GC : STREAM_MAP,
              erase: reserve_erase_q[reserve_slot]
          };
        end
      end
      POOL_READ: begin
        info_en   = 1'b1;
        info_addr = pop_sb_q;
        next_en   = 1'b1;
        next_addr = pop_sb_q;
      end
      POOL_WRITE: begin
        info_en = 1'b1;
        info_we = 1'b1;
        info_addr = pop_sb_q;
        info_wr_data = '{
            state: (pop_reason_q == POP_GRANT || pop_reason_q == POP_CKPT) ? SB_OPEN : SB_RESERVED,
            stream: pop_stream_q,
            erase: info_rd_data.erase
        };
      end
      POOL_CLOSE_READ: begin
        info_en   = 1'b1;
        info_addr = index_t'(close_sb);
      end
      POOL_CLOSE_WRITE: begin
        info_en = 1'b1;
        info_we = 1'b1;
        info_addr = index_t'(close_sb);
        info_wr_data = '{
            state: SB_CLOSED,
            stream: info_rd_data.stream,
            erase: info_rd_data.erase
        };
      end
      POOL_MARK_READ: begin
        info_en   = 1'b1;
        info_addr = mark_addr;
      end
      POOL_MARK_WRITE: begin
        info_en = 1'b1;
        info_we = 1'b1;
        info_addr = mark_addr;
        info_wr_data = '{
            state: SB_VICTIM,
            stream: info_rd_data.stream,
            erase: info_rd_data.erase
        };
      end
      POOL_LOAD_WRITE: begin
        info_en = 1'b1;
        info_we = 1'b1;
        info_addr = load_sb_q;
        info_wr_data = load_info_q;
      end
      POOL_FREE_READ: begin
        info_en   = 1'b1;
        info_addr = release_sb_q;
      end
      POOL_FREE_WRITE: begin
        info_en = 1'b1;
        info_we = 1'b1;
        info_addr = release_sb_q;
        info_wr_data = '{state: SB_FREE, stream: STREAM_HOT, erase: release_erase_q};
        next_en = bucket_nonempty[release_bucket_q];
        next_we = 1'b1;
        next_addr = lookup_tail;
        next_wr_data = release_sb_q;
      end
      default: ;
    endcase
  end

  assign close_pop = state_q == POOL_CLOSE_WRITE;
  assign close_out_of_range = close_valid && 32'(close_sb) >= SUPERBLOCKS;
  assign close_not_open = state_q == POOL_CLOSE_WRITE && info_rd_data.state != SB_OPEN;
  assign mark_not_closed = state_q == POOL_MARK_WRITE && !mark_ckpt_q &&
      info_rd_data.state != SB_CLOSED;
  assign release_not_victim = state_q == POOL_FREE_ADD && info_rd_data.state != SB_VICTIM;

  // CONTROL
  assign sweep_last = sweep_index_q == index_t'(SUPERBLOCKS - 1);
  assign grant_now = state_q == POOL_WRITE && pop_reason_q == POP_GRANT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= POOL_SWEEP;
      sweep_index_q <= '0;
      pop_reason_q <= POP_GRANT;
      pop_stream_q <= STREAM_HOT;
    end else if (sweep_start) begin
      state_q <= POOL_SWEEP;
      sweep_index_q <= '0;
    end else begin
      unique case (state_q)
        POOL_SWEEP: begin
          sweep_index_q <= sweep_index_q + 1'b1;
          if (sweep_last) begin
            state_q <= POOL_IDLE;
          end
        end
        POOL_IDLE: begin
          if (start_close) begin
            state_q <= POOL_CLOSE_READ;
          end else if (start_mark) begin
            state_q <= POOL_MARK_READ;
          end else if (start_release) begin
            state_q <= POOL_FREE_READ;
          end else if (start_load) begin
            state_q <= (load_info.state == SB_FREE) ? POOL_FREE_READ : POOL_LOAD_WRITE;
          end else if (start_pop) begin
            state_q <= POOL_FIND;
            if (refill_gc) begin
              pop_reason_q <= POP_GC_RESERVE;
              pop_stream_q <= STREAM_GC;
            end else if (refill_map) begin
              pop_reason_q <= POP_MAP_RESERVE;
              pop_stream_q <= STREAM_MAP;
            end else if (serve_ckpt) begin
              pop_reason_q <= POP_CKPT;
              pop_stream_q <= STREAM_HOT;
            end else begin
              pop_reason_q <= POP_GRANT;
              pop_stream_q <= serve_gc ? STREAM_GC : serve_map ? STREAM_MAP : host_stream;
            end
          end
        end
        POOL_FIND: state_q <= POOL_HEAD;
        POOL_HEAD: state_q <= POOL_READ;
        POOL_READ: state_q <= POOL_WRITE;
        POOL_WRITE: state_q <= POOL_IDLE;
        POOL_CLOSE_READ: state_q <= POOL_CLOSE_WRITE;
        POOL_CLOSE_WRITE: state_q <= POOL_CLOSE_SEND;
        POOL_CLOSE_SEND: begin
          if (close_op_ready) begin
            state_q <= POOL_IDLE;
          end
        end
        POOL_MARK_READ: state_q <= POOL_MARK_WRITE;
        POOL_MARK_WRITE: state_q <= POOL_IDLE;
        POOL_FREE_READ: state_q <= POOL_FREE_ADD;
        POOL_FREE_ADD: state_q <= POOL_FREE_PLACE;
        POOL_FREE_PLACE: state_q <= POOL_FREE_ENDS;
        POOL_FREE_ENDS: state_q <= POOL_FREE_WRITE;
        POOL_FREE_WRITE: state_q <= POOL_IDLE;
        POOL_LOAD_WRITE: state_q <= POOL_IDLE;
        default: state_q <= POOL_IDLE;
      endcase
    end
  end

  // The bucket search and the read of its ends take a cycle each, and an erased superblock looks up
  // the tail of its bucket before it is linked in
  assign lookup_valid = state_q == POOL_FIND || state_q == POOL_FREE_ENDS;
  assign lookup_bucket = (state_q == POOL_FREE_ENDS) ? release_bucket_q :
      (pop_stream_q == STREAM_GC) ? highest_bucket : lowest_bucket;

  always_ff @(posedge clk) begin
    if (state_q == POOL_FIND) begin
      pop_bucket_q <= lookup_bucket;
    end
    if (state_q == POOL_HEAD) begin
      pop_sb_q   <= lookup_head;
      pop_tail_q <= lookup_tail;
    end
    if (state_q == POOL_CLOSE_WRITE) begin
      close_stream_q <= info_rd_data.stream;
      close_erase_q <= info_rd_data.erase;
      close_sb_q <= index_t'(close_sb);
    end
  end

  // Close forwarded to the count pipeline, which links the superblock into its buckets
  assign close_op_valid  = state_q == POOL_CLOSE_SEND;
  assign close_op_sb     = close_sb_q;
  assign close_op_stream = close_stream_q;
  assign close_op_erase  = close_erase_q;

  // Victim marks and erased superblocks, one of each held until the state machine takes it
  assign mark_busy       = mark_pending_q;
  assign release_ready   = !release_pending_q && !load_free_q && state_q != POOL_SWEEP;
  assign load_ready      = start_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_pending_q <= 1'b0;
      release_pending_q <= 1'b0;
      load_free_q <= 1'b0;
    end else if (sweep_start) begin
      mark_pending_q <= 1'b0;
      release_pending_q <= 1'b0;
      load_free_q <= 1'b0;
    end else begin
      if (start_load && load_info.state == SB_FREE) begin
        load_free_q <= 1'b1;
      end else if (state_q == POOL_FREE_WRITE) begin
        load_free_q <= 1'b0;
      end
      if (mark_valid) begin
        mark_pending_q <= 1'b1;
      end else if (state_q == POOL_MARK_WRITE && !mark_ckpt_q) begin
        mark_pending_q <= 1'b0;
      end
      if (release_valid && release_ready) begin
        release_pending_q <= 1'b1;
      end else if (state_q == POOL_FREE_WRITE) begin
        release_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mark_valid) begin
      mark_sb_q <= index_t'(mark_sb);
    end
    if (release_valid && release_ready) begin
      release_sb_q <= index_t'(release_sb);
    end
    if (start_load) begin
      load_sb_q   <= load_sb;
      load_info_q <= load_info;
    end
    if (start_load && load_info.state == SB_FREE) begin
      release_sb_q <= load_sb;
    end
    if (state_q == POOL_FREE_ADD) begin
      release_erase_q <= load_free_q ? load_info_q.erase : info_rd_data.erase + 1'b1;
    end
    if (state_q == POOL_FREE_PLACE) begin
      release_bucket_q <= place_bucket;
      release_base_q   <= place_base;
    end
  end

  // List updates
  // A pop moves the head on, and an erased superblock goes in at the tail of its bucket.
  logic pop_last;

  assign pop_last = pop_sb_q == pop_tail_q;
  assign wear_clear = state_q == POOL_SWEEP;
  assign fill_valid = (state_q == POOL_SWEEP && sweep_last &&
      (sweep_free_seen_q || !sweep_retired)) || state_q == POOL_FREE_WRITE;
  assign empty_valid = state_q == POOL_WRITE && pop_last;

  always_comb begin
    head_valid  = 1'b0;
    head_bucket = '0;
    head_sb     = '0;
    tail_valid  = 1'b0;
    tail_bucket = '0;
    tail_sb     = '0;
    if (state_q == POOL_SWEEP) begin
      head_valid = 1'b1;
      head_sb    = sweep_free_seen_q ? sweep_first_q : sweep_index_q;
      tail_valid = 1'b1;
      tail_sb    = sweep_retired ? sweep_last_free_q : sweep_index_q;
    end else if (state_q == POOL_WRITE) begin
      head_valid  = 1'b1;
      head_bucket = pop_bucket_q;
      head_sb     = next_rd_data;
    end else if (state_q == POOL_FREE_WRITE) begin
      head_valid  = !bucket_nonempty[release_bucket_q];
      head_bucket = release_bucket_q;
      head_sb     = release_sb_q;
      tail_valid  = 1'b1;
      tail_bucket = release_bucket_q;
      tail_sb     = release_sb_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
    end else if (state_q == POOL_SWEEP && !sweep_start) begin
      free_count_q <= sweep_free_count_q + (MM_SB_W + 1)'(!sweep_retired);
    end else if (state_q == POOL_WRITE) begin
      free_count_q <= free_count_q - 1'b1;
    end else if (state_q == POOL_FREE_WRITE) begin
      free_count_q <= free_count_q + 1'b1;
    end
  end

  // Reserves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q[0] <= 1'b0;
      reserve_valid_q[1] <= 1'b0;
      map_reserve_open_q <= 1'b0;
    end else if (sweep_start || state_q == POOL_SWEEP) begin
      reserve_valid_q[0] <= 1'b0;
      reserve_valid_q[1] <= 1'b0;
      map_reserve_open_q <= 1'b0;
    end else begin
      if (state_q == POOL_WRITE && pop_reason_q == POP_GC_RESERVE) begin
        reserve_valid_q[0] <= 1'b1;
      end else if (grant_reserve && serve_gc) begin
        reserve_valid_q[0] <= 1'b0;
      end
      if (state_q == POOL_WRITE && pop_reason_q == POP_MAP_RESERVE) begin
        reserve_valid_q[1] <= 1'b1;
        map_reserve_open_q <= 1'b0;
      end else if (grant_reserve && serve_map) begin
        reserve_valid_q[1] <= 1'b0;
        map_reserve_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == POOL_WRITE &&
        (pop_reason_q == POP_GC_RESERVE || pop_reason_q == POP_MAP_RESERVE)) begin
      reserve_sb_q[pop_reason_q==POP_MAP_RESERVE] <= pop_sb_q;
      reserve_erase_q[pop_reason_q==POP_MAP_RESERVE] <= info_rd_data.erase;
    end
  end

  // Pending takes, one per stream
  logic grant_fire;
  stream_e grant_stream;
  index_t grant_sb;

  assign grant_fire = grant_reserve || grant_now;
  assign grant_stream = grant_reserve ? (serve_gc ? STREAM_GC : STREAM_MAP) : pop_stream_q;
  assign grant_sb = grant_reserve ? reserve_sb_q[reserve_slot] : pop_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_pending_q   <= '0;
      host_turn_cold_q <= 1'b0;
    end else if (sweep_start) begin
      take_pending_q <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (take_accept && alloc_blk_take == stream_e'(s)) begin
          take_pending_q[s] <= 1'b1;
        end else if (grant_fire && grant_stream == stream_e'(s)) begin
          take_pending_q[s] <= 1'b0;
        end
      end
      if (grant_fire && (grant_stream == STREAM_HOT || grant_stream == STREAM_COLD)) begin
        host_turn_cold_q <= grant_stream == STREAM_HOT;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_alloc_grant_valid <= 1'b0;
    end else begin
      blk_alloc_grant_valid <= grant_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_fire) begin
      blk_alloc_grant.stream <= grant_stream;
      blk_alloc_grant.sb <= sb_t'(grant_sb);
    end
  end

  // CHECKPOINT SUPERBLOCKS
  // A checkpoint superblock is taken like a host superblock and stays open, so it never enters the
  // buckets. Once released it becomes a victim with no valid slot, and mm_gc erases it.
  assign ckpt_take_ready = !ckpt_pending_q && !ckpt_grant_valid && state_q != POOL_SWEEP;
  assign ckpt_release_ready = !ckpt_mark_pending_q && !ckpt_victim_valid_q && state_q != POOL_SWEEP;
  assign mark_addr = mark_ckpt_q ? ckpt_mark_sb_q : mark_sb_q;
  assign ckpt_out_of_range = ckpt_release_valid && 32'(ckpt_release_sb) >= SUPERBLOCKS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_pending_q <= 1'b0;
      ckpt_grant_valid <= 1'b0;
      ckpt_mark_pending_q <= 1'b0;
      mark_ckpt_q <= 1'b0;
      ckpt_victim_valid_q <= 1'b0;
    end else if (sweep_start) begin
      ckpt_pending_q <= 1'b0;
      ckpt_grant_valid <= 1'b0;
      ckpt_mark_pending_q <= 1'b0;
      mark_ckpt_q <= 1'b0;
      ckpt_victim_valid_q <= 1'b0;
    end else begin
      ckpt_grant_valid <= state_q == POOL_WRITE && pop_reason_q == POP_CKPT;
      if (ckpt_take_valid && ckpt_take_ready) begin
        ckpt_pending_q <= 1'b1;
      end else if (state_q == POOL_WRITE && pop_reason_q == POP_CKPT) begin
        ckpt_pending_q <= 1'b0;
      end
      if (state_q == POOL_IDLE && !start_close) begin
        mark_ckpt_q <= !mark_pending_q && ckpt_mark_pending_q;
      end
      if (ckpt_release_valid && ckpt_release_ready) begin
        ckpt_mark_pending_q <= 1'b1;
      end else if (state_q == POOL_MARK_WRITE && mark_ckpt_q) begin
        ckpt_mark_pending_q <= 1'b0;
      end
      if (state_q == POOL_MARK_WRITE && mark_ckpt_q) begin
        ckpt_victim_valid_q <= 1'b1;
      end else if (ckpt_victim_ready) begin
        ckpt_victim_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == POOL_WRITE && pop_reason_q == POP_CKPT) begin
      ckpt_grant_sb <= pop_sb_q;
    end
    if (ckpt_release_valid && ckpt_release_ready) begin
      ckpt_mark_sb_q <= index_t'(ckpt_release_sb);
    end
    if (state_q == POOL_MARK_WRITE && mark_ckpt_q) begin
      ckpt_victim_erase <= info_rd_data.erase;
    end
  end

  assign ckpt_victim_valid = ckpt_victim_valid_q;
  assign ckpt_victim_sb = ckpt_mark_sb_q;

  // POOL EMPTY
  // One pulse per host stream each time it starts waiting at or below the critical watermark
  logic [1:0] host_refused;
  logic [1:0] host_episode_start;

  assign host_refused[0] = take_pending_q[STREAM_HOT] && !host_allowed;
  assign host_refused[1] = take_pending_q[STREAM_COLD] && !host_allowed;
  assign host_episode_start = host_refused & ~episode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      episode_q  <= '0;
      pool_empty <= 1'b0;
    end else begin
      pool_empty <= |host_episode_start && state_q != POOL_SWEEP;
      for (int h = 0; h < 2; h++) begin
        if (!take_pending_q[h]) begin
          episode_q[h] <= 1'b0;
        end else if (host_refused[h] && state_q != POOL_SWEEP) begin
          episode_q[h] <= 1'b1;
        end
      end
    end
  end

  // STATUS
  assign free_count = usable_count;
  assign free_any = bucket_any;
  assign map_reserve_open = map_reserve_open_q;
  // A load sweep leaves the pool empty, so its reserves are filled only by the loaded superblocks
  assign sweep_done = state_q != POOL_SWEEP && ((reserve_valid_q[0] && reserve_valid_q[1]) ||
      sweep_load);
  assign quiet = state_q == POOL_IDLE && !close_valid && !mark_pending_q && !release_pending_q &&
      !ckpt_mark_pending_q;

endmodule
