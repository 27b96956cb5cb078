// Valid-count and erase-count buckets of closed superblocks, and the victim pick.
module mm_blk_bucket
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            hold,
    input  logic                            swept,
    input  logic                            sweep_start,
    output logic                            quiet,
    // Events from the count pipeline
    input  logic                            event_valid,
    input  logic                            event_link,
    input  logic         [        SB_W-1:0] event_sb,
    input  logic                            event_map,
    input  logic         [             7:0] event_from,
    input  logic         [             7:0] event_to,
    input  logic         [  MM_ERASE_W-1:0] event_erase,
    output logic                            event_afull,
    // Victim marking in the count pipeline
    input  logic                            count_idle,
    input  logic                            close_accept,
    input  logic                            close_issue,
    output logic                            pick_hold,
    output logic                            victim_valid,
    input  logic                            victim_ready,
    output logic         [        SB_W-1:0] victim_sb,
    input  logic                            victim_done,
    input  stream_e                         victim_stream,
    input  logic         [MM_SBCOUNT_W-1:0] victim_count,
    input  logic         [             7:0] victim_bucket,
    input  logic         [  MM_ERASE_W-1:0] victim_erase,
    // GC port
    input  logic                            gc_blk_victim_req_valid,
    output logic                            gc_blk_victim_req_ready,
    input  victim_kind_e                    gc_blk_victim_req,
    output logic                            blk_gc_victim_valid,
    output gc_victim_t                      blk_gc_victim,
    output logic                            mark_valid,
    output logic         [        SB_W-1:0] mark_sb,
    input  logic                            mark_busy,
    // Status
    output logic                            closed_any,
    output logic         [  MM_ERASE_W-1:0] closed_min,
    output logic         [       MM_SB_W:0] map_closed
);

  localparam int unsigned VALID_BUCKETS = MM_GC_BUCKETS;
  localparam int unsigned ERASE_BUCKETS = 64;
  localparam int unsigned ERASE_BUCKET_W = $clog2(ERASE_BUCKETS);
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned EVENT_AFULL = EVENT_DEPTH - 4;  // room for what the pipeline holds

  typedef logic [SB_W-1:0] index_t;

  typedef struct packed {
    logic link;
    index_t sb;
    logic map;
    logic [7:0] from;
    logic [7:0] to;
    logic [MM_ERASE_W-1:0] erase;
  } event_t;

  typedef struct packed {
    index_t head;
    index_t tail;
  } ends_t;

  typedef struct packed {
    logic [ERASE_BUCKET_W-1:0] bucket;
    index_t prev;
  } erase_prev_t;

  typedef enum logic [3:0] {
    BUCKET_IDLE,
    BUCKET_UNLINK_READ,
    BUCKET_UNLINK_WRITE,
    BUCKET_LINK_READ,
    BUCKET_LINK_ENDS,
    BUCKET_LINK_WRITE,
    BUCKET_PICK_FIND,
    BUCKET_PICK_HEAD,
    BUCKET_PICK_LATCH,
    BUCKET_PICK_ISSUE,
    BUCKET_PICK_WAIT,
    BUCKET_ERASE_READ,
    BUCKET_ERASE_ENDS,
    BUCKET_ERASE_WRITE,
    BUCKET_RESPOND
  } bucket_state_e;

  bucket_state_e state_q;

  // Open primitive outputs and checker flags, watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic event_fifo_ready;
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  logic [VALID_BUCKETS-1:0] lowest_onehot;
  logic [ERASE_BUCKET_W-1:0] erase_highest_bucket;
  logic [MM_ERASE_W-1:0] erase_highest;
  logic unlink_not_member;
  // verilator lint_on UNUSEDSIGNAL

  // EVENT QUEUE
  event_t event_in;
  event_t event_head;
  logic event_head_valid;
  logic event_pop;

  assign event_in = '{
          link: event_link,
          sb: event_sb,
          map: event_map,
          from : event_from,
          to: event_to,
          erase: event_erase
      };

  mm_fifo #(
      .WIDTH      ($bits(event_t)),
      .DEPTH      (EVENT_DEPTH),
      .ALMOST_FULL(EVENT_AFULL)
  ) u_event_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (event_valid),
      .in_ready   (event_fifo_ready),
      .in_data    (event_in),
      .out_valid  (event_head_valid),
      .out_ready  (event_pop),
      .out_data   (event_head),
      .count      (event_count),
      .almost_full(event_afull)
  );

  // CURRENT OPERATION
  index_t sb_q;
  logic map_q;
  logic link_q;
  logic victim_q;
  logic [7:0] from_q;
  logic [7:0] to_q;
  logic [MM_ERASE_W-1:0] erase_q;
  logic pick_pending_q;
  victim_kind_e pick_kind_q;
  logic found_q;
  stream_e found_stream_q;
  logic [MM_SBCOUNT_W-1:0] found_count_q;
  logic [7:0] pick_bucket_q;
  logic [ERASE_BUCKET_W-1:0] erase_bucket_q;
  logic erase_base_q;

  // CLOSES AHEAD OF A PICK
  // A close received before the victim request is let into the pipeline and linked before the
  // pick, so a superblock closed ahead of the request is a candidate. Later closes wait behind it.
  localparam int unsigned CLOSE_COUNT_W = SB_W + 1;

  logic [CLOSE_COUNT_W-1:0] closes_open_q;
  logic [CLOSE_COUNT_W-1:0] closes_open_next;
  logic [CLOSE_COUNT_W-1:0] closes_ahead_q;
  logic victim_accept;

  assign closes_open_next = closes_open_q + CLOSE_COUNT_W'(close_accept) -
      CLOSE_COUNT_W'(close_issue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closes_open_q  <= '0;
      closes_ahead_q <= '0;
    end else begin
      closes_open_q <= closes_open_next;
      if (victim_accept) begin
        closes_ahead_q <= closes_open_next;
      end else if (close_issue && closes_ahead_q != '0) begin
        closes_ahead_q <= closes_ahead_q - 1'b1;
      end
    end
  end

  logic pick_start;
  assign pick_start = pick_pending_q && closes_ahead_q == '0 && !event_head_valid && count_idle &&
      !mark_busy;
  assign event_pop = state_q == BUCKET_IDLE && !pick_start && event_head_valid;

  // VALID-COUNT BUCKETS
  // Heads and tails sit in a RAM addressed by {map, bucket}, the non-empty flags in flops.
  logic [1:0][VALID_BUCKETS-1:0] valid_nonempty_q;
  logic lowest_valid;
  logic [7:0] lowest_bucket;

  mm_prio_enc #(
      .WIDTH(VALID_BUCKETS)
  ) u_lowest_enc (
      .request(valid_nonempty_q[pick_kind_q==VICTIM_MAP]),
      .valid  (lowest_valid),
      .index  (lowest_bucket),
      .onehot (lowest_onehot)
  );

  logic ends_en;
  logic ends_we;
  logic [8:0] ends_addr;
  ends_t ends_wr_data;
  ends_t ends_rd_data;
  logic next_en;
  logic next_we;
  index_t next_addr;
  index_t next_wr_data;
  index_t next_rd_data;
  logic prev_en;
  logic prev_we;
  index_t prev_addr;
  index_t prev_wr_data;
  index_t prev_rd_data;

  mm_ram_1p #(
      .DEPTH(2 * VALID_BUCKETS),
      .WIDTH($bits(ends_t))
  ) u_ends_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (ends_en),
      .we     (ends_we),
      .addr   (ends_addr),
      .wr_data(ends_wr_data),
      .rd_data(ends_rd_data)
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

  mm_ram_1p #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(SB_W)
  ) u_prev_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (prev_en),
      .we     (prev_we),
      .addr   (prev_addr),
      .wr_data(prev_wr_data),
      .rd_data(prev_rd_data)
  );

  // ERASE-COUNT BUCKETS OF CLOSED DATA SUPERBLOCKS
  logic erase_next_en;
  logic erase_next_we;
  index_t erase_next_addr;
  index_t erase_next_wr_data;
  index_t erase_next_rd_data;
  logic erase_prev_en;
  logic erase_prev_we;
  index_t erase_prev_addr;
  erase_prev_t erase_prev_wr_data;
  erase_prev_t erase_prev_rd_data;

  mm_ram_1p #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(SB_W)
  ) u_erase_next_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (erase_next_en),
      .we     (erase_next_we),
      .addr   (erase_next_addr),
      .wr_data(erase_next_wr_data),
      .rd_data(erase_next_rd_data)
  );

  mm_ram_1p #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH($bits(erase_prev_t))
  ) u_erase_prev_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (erase_prev_en),
      .we     (erase_prev_we),
      .addr   (erase_prev_addr),
      .wr_data(erase_prev_wr_data),
      .rd_data(erase_prev_rd_data)
  );

  logic [ERASE_BUCKET_W-1:0] place_bucket;
  logic place_base;
  logic fill_valid;
  logic empty_valid;
  logic head_valid;
  index_t head_sb;
  logic tail_valid;
  index_t tail_sb;
  logic erase_lookup_valid;
  logic [ERASE_BUCKET_W-1:0] erase_lookup_bucket;
  index_t erase_lookup_head;
  index_t erase_lookup_tail;
  logic [ERASE_BUCKETS-1:0] erase_nonempty;
  logic [ERASE_BUCKET_W-1:0] erase_lowest_bucket;
  logic [ERASE_BUCKET_W-1:0] erase_list_bucket;

  mm_blk_wear #(
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_wear (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (sweep_start),
      .place_erase   (erase_q),
      .place_bucket  (place_bucket),
      .place_base    (place_base),
      .fill_valid    (fill_valid),
      .fill_bucket   (erase_bucket_q),
      .fill_erase    (erase_q),
      .fill_base     (erase_base_q),
      .empty_valid   (empty_valid),
      .empty_bucket  (erase_list_bucket),
      .head_valid    (head_valid),
      .head_bucket   (erase_list_bucket),
      .head_sb       (head_sb),
      .tail_valid    (tail_valid),
      .tail_bucket   (erase_list_bucket),
      .tail_sb       (tail_sb),
      .lookup_valid  (erase_lookup_valid),
      .lookup_bucket (erase_lookup_bucket),
      .lookup_head   (erase_lookup_head),
      .lookup_tail   (erase_lookup_tail),
      .nonempty      (erase_nonempty),
      .any           (closed_any),
      .lowest_bucket (erase_lowest_bucket),
      .lowest_erase  (closed_min),
      .highest_bucket(erase_highest_bucket),
      .highest_erase (erase_highest)
  );

  // LIST ACCESSES
  // Unlink reads the neighbours and the ends in one cycle and rewrites them in the next. The head
  // keeps a stale previous pointer and the tail a stale next pointer, because neither is read.
  index_t unlink_prev;
  index_t unlink_next;
  logic   unlink_head;
  logic   unlink_tail;
  logic   link_nonempty;
  index_t erase_unlink_prev;
  logic   erase_unlink_head;
  logic   erase_unlink_tail;

  assign unlink_prev = prev_rd_data;
  assign unlink_next = next_rd_data;
  assign unlink_head = ends_rd_data.head == sb_q;
  assign unlink_tail = ends_rd_data.tail == sb_q;
  assign link_nonempty = valid_nonempty_q[map_q][to_q];
  assign erase_list_bucket = state_q == BUCKET_LINK_WRITE ? erase_bucket_q :
      erase_prev_rd_data.bucket;
  assign erase_unlink_prev = erase_prev_rd_data.prev;

  // The ends of an erase-count bucket come from the RAM of u_wear a cycle after the lookup. The cold
  // pick takes the head of the lowest bucket, a close the tail of its bucket, and an erase unlink
  // both ends of the bucket it leaves.
  assign erase_lookup_valid = (state_q == BUCKET_PICK_FIND && pick_kind_q == VICTIM_COLD) ||
      state_q == BUCKET_LINK_ENDS || state_q == BUCKET_ERASE_ENDS;

  always_comb begin
    unique case (state_q)
      BUCKET_LINK_ENDS:  erase_lookup_bucket = erase_bucket_q;
      BUCKET_ERASE_ENDS: erase_lookup_bucket = erase_prev_rd_data.bucket;
      default:           erase_lookup_bucket = erase_lowest_bucket;
    endcase
  end
  assign erase_unlink_head = erase_lookup_head == sb_q;
  assign erase_unlink_tail = erase_lookup_tail == sb_q;
  assign unlink_not_member = state_q == BUCKET_UNLINK_WRITE && !valid_nonempty_q[map_q][from_q];

  always_comb begin
    ends_en = 1'b0;
    ends_we = 1'b0;
    ends_addr = '0;
    ends_wr_data = '0;
    next_en = 1'b0;
    next_we = 1'b0;
    next_addr = '0;
    next_wr_data = '0;
    prev_en = 1'b0;
    prev_we = 1'b0;
    prev_addr = '0;
    prev_wr_data = '0;
    erase_next_en = 1'b0;
    erase_next_we = 1'b0;
    erase_next_addr = '0;
    erase_next_wr_data = '0;
    erase_prev_en = 1'b0;
    erase_prev_we = 1'b0;
    erase_prev_addr = '0;
    erase_prev_wr_data = '0;
    fill_valid = 1'b0;
    empty_valid = 1'b0;
    head_valid = 1'b0;
    head_sb = sb_q;
    tail_valid = 1'b0;
    tail_sb = sb_q;
    unique case (state_q)
      BUCKET_UNLINK_READ: begin
        ends_en   = 1'b1;
        ends_addr = {map_q, from_q};
        next_en   = 1'b1;
        next_addr = sb_q;
        prev_en   = 1'b1;
        prev_addr = sb_q;
      end
      BUCKET_UNLINK_WRITE: begin
        ends_addr = {map_q, from_q};
        if (unlink_head && !unlink_tail) begin
          ends_en = 1'b1;
          ends_we = 1'b1;
          ends_wr_data = '{head: unlink_next, tail: ends_rd_data.tail};
        end else if (unlink_tail && !unlink_head) begin
          ends_en = 1'b1;
          ends_we = 1'b1;
          ends_wr_data = '{head: ends_rd_data.head, tail: unlink_prev};
        end else if (!unlink_head && !unlink_tail) begin
          next_en = 1'b1;
          next_we = 1'b1;
          next_addr = unlink_prev;
          next_wr_data = unlink_next;
          prev_en = 1'b1;
          prev_we = 1'b1;
          prev_addr = unlink_next;
          prev_wr_data = unlink_prev;
        end
      end
      BUCKET_LINK_READ: begin
        ends_en   = 1'b1;
        ends_addr = {map_q, to_q};
      end
      BUCKET_LINK_ENDS: begin
        ends_en   = 1'b1;
        ends_addr = {map_q, to_q};
      end
      BUCKET_LINK_WRITE: begin
        ends_en = 1'b1;
        ends_we = 1'b1;
        ends_addr = {map_q, to_q};
        ends_wr_data = link_nonempty ?
        '{head: ends_rd_data.head, tail: sb_q}
        :
        '{head: sb_q, tail: sb_q};
        next_en = link_nonempty;
        next_we = 1'b1;
        next_addr = ends_rd_data.tail;
        next_wr_data = sb_q;
        prev_en = 1'b1;
        prev_we = 1'b1;
        prev_addr = sb_q;
        prev_wr_data = ends_rd_data.tail;
        if (link_q && !map_q) begin
          erase_next_en = erase_nonempty[erase_bucket_q];
          erase_next_we = 1'b1;
          erase_next_addr = erase_lookup_tail;
          erase_next_wr_data = sb_q;
          erase_prev_en = 1'b1;
          erase_prev_we = 1'b1;
          erase_prev_addr = sb_q;
          erase_prev_wr_data = '{bucket: erase_bucket_q, prev: erase_lookup_tail};
          fill_valid = 1'b1;
          head_valid = !erase_nonempty[erase_bucket_q];
          tail_valid = 1'b1;
        end
      end
      BUCKET_PICK_HEAD: begin
        ends_en   = 1'b1;
        ends_addr = {pick_kind_q == VICTIM_MAP, pick_bucket_q};
      end
      BUCKET_ERASE_READ, BUCKET_ERASE_ENDS: begin
        erase_next_en   = 1'b1;
        erase_next_addr = sb_q;
        erase_prev_en   = 1'b1;
        erase_prev_addr = sb_q;
      end
      BUCKET_ERASE_WRITE: begin
        if (erase_unlink_head && erase_unlink_tail) begin
          empty_valid = 1'b1;
        end else if (erase_unlink_head) begin
          head_valid = 1'b1;
          head_sb = erase_next_rd_data;
        end else if (erase_unlink_tail) begin
          tail_valid = 1'b1;
          tail_sb = erase_unlink_prev;
        end else begin
          erase_next_en = 1'b1;
          erase_next_we = 1'b1;
          erase_next_addr = erase_unlink_prev;
          erase_next_wr_data = erase_next_rd_data;
          erase_prev_en = 1'b1;
          erase_prev_we = 1'b1;
          erase_prev_addr = erase_next_rd_data;
          erase_prev_wr_data = '{bucket: erase_list_bucket, prev: erase_unlink_prev};
        end
      end
      default: ;
    endcase
  end

  // CONTROL
  assign gc_blk_victim_req_ready = !pick_pending_q && swept && !hold;
  assign victim_accept = gc_blk_victim_req_valid && gc_blk_victim_req_ready;
  assign pick_hold = pick_pending_q && closes_ahead_q == '0;
  assign victim_valid = state_q == BUCKET_PICK_ISSUE;
  assign victim_sb = sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUCKET_IDLE;
      pick_pending_q <= 1'b0;
      pick_kind_q <= VICTIM_DATA;
    end else begin
      if (victim_accept) begin
        pick_pending_q <= 1'b1;
        pick_kind_q <= gc_blk_victim_req;
      end else if (state_q == BUCKET_RESPOND) begin
        pick_pending_q <= 1'b0;
      end
      unique case (state_q)
        BUCKET_IDLE: begin
          if (pick_start) begin
            state_q <= BUCKET_PICK_FIND;
          end else if (event_head_valid) begin
            state_q <= event_head.link ? BUCKET_LINK_READ : BUCKET_UNLINK_READ;
          end
        end
        BUCKET_UNLINK_READ: state_q <= BUCKET_UNLINK_WRITE;
        BUCKET_UNLINK_WRITE: begin
          if (!victim_q) begin
            state_q <= BUCKET_LINK_READ;
          end else if (map_q) begin
            state_q <= BUCKET_RESPOND;
          end else begin
            state_q <= BUCKET_ERASE_READ;
          end
        end
        BUCKET_LINK_READ: state_q <= (link_q && !map_q) ? BUCKET_LINK_ENDS : BUCKET_LINK_WRITE;
        BUCKET_LINK_ENDS: state_q <= BUCKET_LINK_WRITE;
        BUCKET_LINK_WRITE: state_q <= BUCKET_IDLE;
        BUCKET_PICK_FIND: begin
          if (pick_kind_q == VICTIM_COLD) begin
            state_q <= closed_any ? BUCKET_PICK_LATCH : BUCKET_RESPOND;
          end else begin
            state_q <= lowest_valid ? BUCKET_PICK_HEAD : BUCKET_RESPOND;
          end
        end
        BUCKET_PICK_HEAD: state_q <= BUCKET_PICK_LATCH;
        BUCKET_PICK_LATCH: state_q <= BUCKET_PICK_ISSUE;
        BUCKET_PICK_ISSUE: begin
          if (victim_ready) begin
            state_q <= BUCKET_PICK_WAIT;
          end
        end
        BUCKET_PICK_WAIT: begin
          if (victim_done) begin
            state_q <= BUCKET_UNLINK_READ;
          end
        end
        BUCKET_ERASE_READ: state_q <= BUCKET_ERASE_ENDS;
        BUCKET_ERASE_ENDS: state_q <= BUCKET_ERASE_WRITE;
        BUCKET_ERASE_WRITE: state_q <= BUCKET_RESPOND;
        BUCKET_RESPOND: state_q <= BUCKET_IDLE;
        default: state_q <= BUCKET_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      BUCKET_IDLE: begin
        victim_q <= 1'b0;
        found_q  <= 1'b0;
        if (event_pop) begin
          sb_q <= event_head.sb;
          map_q <= event_head.map;
          link_q <= event_head.link;
          from_q <= event_head.from;
          to_q <= event_head.to;
          erase_q <= event_head.erase;
        end
      end
      BUCKET_LINK_READ: begin
        erase_bucket_q <= place_bucket;
        erase_base_q   <= place_base;
      end
      BUCKET_PICK_FIND: pick_bucket_q <= lowest_bucket;
      BUCKET_PICK_LATCH: begin
        sb_q <= (pick_kind_q == VICTIM_COLD) ? erase_lookup_head : ends_rd_data.head;
      end
      BUCKET_PICK_WAIT: begin
        victim_q <= 1'b1;
        found_q <= 1'b1;
        map_q <= victim_stream == STREAM_MAP;
        from_q <= victim_bucket;
        erase_q <= victim_erase;
        found_stream_q <= victim_stream;
        found_count_q <= victim_count;
      end
      default: ;
    endcase
  end

  // Non-empty flags of the valid-count buckets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_nonempty_q <= '0;
    end else if (sweep_start) begin
      valid_nonempty_q <= '0;
    end else if (state_q == BUCKET_UNLINK_WRITE && unlink_head && unlink_tail) begin
      valid_nonempty_q[map_q][from_q] <= 1'b0;
    end else if (state_q == BUCKET_LINK_WRITE) begin
      valid_nonempty_q[map_q][to_q] <= 1'b1;
    end
  end

  // Closed map superblocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_closed <= '0;
    end else if (sweep_start) begin
      map_closed <= '0;
    end else if (state_q == BUCKET_LINK_WRITE && link_q && map_q) begin
      map_closed <= map_closed + 1'b1;
    end else if (state_q == BUCKET_RESPOND && found_q && map_q) begin
      map_closed <= map_closed - 1'b1;
    end
  end

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_gc_victim_valid <= 1'b0;
      mark_valid <= 1'b0;
    end else begin
      blk_gc_victim_valid <= state_q == BUCKET_RESPOND;
      mark_valid <= state_q == BUCKET_RESPOND && found_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BUCKET_RESPOND) begin
      blk_gc_victim.found <= found_q;
      blk_gc_victim.kind <= pick_kind_q;
      blk_gc_victim.sb <= found_q ? sb_t'(sb_q) : '0;
      blk_gc_victim.stream <= found_q ? found_stream_q : STREAM_HOT;
      blk_gc_victim.valid <= found_q ? found_count_q : '0;
      blk_gc_victim.erase <= found_q ? erase_q : '0;
      blk_gc_victim.summary_lost <= 1'b0;
      mark_sb <= sb_q;
    end
  end

  assign quiet = state_q == BUCKET_IDLE && !event_head_valid && !pick_pending_q;

endmodule
