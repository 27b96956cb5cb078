// Erase-count buckets of a superblock set: heads, tails, bounds, and the lowest and highest bucket.
module mm_blk_wear
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1,
    localparam int unsigned BUCKETS = 64,
    localparam int unsigned BUCKET_W = $clog2(BUCKETS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    // Placement of a new member
    input  logic [MM_ERASE_W-1:0] place_erase,
    output logic [  BUCKET_W-1:0] place_bucket,
    output logic                  place_base,
    // List updates
    input  logic                  fill_valid,
    input  logic [  BUCKET_W-1:0] fill_bucket,
    input  logic [MM_ERASE_W-1:0] fill_erase,
    input  logic                  fill_base,
    input  logic                  empty_valid,
    input  logic [  BUCKET_W-1:0] empty_bucket,
    input  logic                  head_valid,
    input  logic [  BUCKET_W-1:0] head_bucket,
    input  logic [      SB_W-1:0] head_sb,
    input  logic                  tail_valid,
    input  logic [  BUCKET_W-1:0] tail_bucket,
    input  logic [      SB_W-1:0] tail_sb,
    // Ends of one bucket, answered in the next cycle
    input  logic                  lookup_valid,
    input  logic [  BUCKET_W-1:0] lookup_bucket,
    output logic [      SB_W-1:0] lookup_head,
    output logic [      SB_W-1:0] lookup_tail,
    output logic [   BUCKETS-1:0] nonempty,
    // Registered summary, one cycle behind the lists
    output logic                  any,
    output logic [  BUCKET_W-1:0] lowest_bucket,
    output logic [MM_ERASE_W-1:0] lowest_erase,
    output logic [  BUCKET_W-1:0] highest_bucket,
    output logic [MM_ERASE_W-1:0] highest_erase
);

  typedef struct packed {
    logic [SB_W-1:0] head;
    logic [SB_W-1:0] tail;
  } ends_t;

  logic [BUCKETS-1:0] nonempty_q;
  logic [BUCKET_W-1:0] base_q;  // bucket of the lowest erase count

  // Open encoder outputs
  // verilator lint_off UNUSEDSIGNAL
  logic [BUCKETS-1:0] above_onehot;
  logic [BUCKETS-1:0] wrapped_onehot;
  logic [BUCKETS-1:0] top_onehot;
  logic [BUCKETS-1:0] below_onehot;
  logic top_valid;
  // verilator lint_on UNUSEDSIGNAL

  // LOWEST AND HIGHEST
  // Bucket b holds the counts at offset b - base, modulo 64. The lowest is the first non-empty
  // bucket at or above the base, or failing that the first one below it. The highest is the last
  // non-empty bucket below the base, or failing that the last one at or above it.
  logic [BUCKETS-1:0] above_base;
  logic [BUCKETS-1:0] below_base;
  logic [BUCKETS-1:0] above_reversed;
  logic [BUCKETS-1:0] below_reversed;
  logic above_valid;
  logic below_valid;
  logic any_comb;
  logic [BUCKET_W-1:0] above_index;
  logic [BUCKET_W-1:0] wrapped_index;
  logic [BUCKET_W-1:0] top_index;
  logic [BUCKET_W-1:0] below_index;
  logic [BUCKET_W-1:0] lowest_comb;
  logic [BUCKET_W-1:0] highest_comb;

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      above_base[b] = nonempty_q[b] && BUCKET_W'(b) >= base_q;
      below_base[b] = nonempty_q[b] && BUCKET_W'(b) < base_q;
    end
    for (int b = 0; b < BUCKETS; b++) begin
      above_reversed[b] = above_base[BUCKETS-1-b];
      below_reversed[b] = below_base[BUCKETS-1-b];
    end
  end

  mm_prio_enc #(
      .WIDTH(BUCKETS)
  ) u_above_enc (
      .request(above_base),
      .valid  (above_valid),
      .index  (above_index),
      .onehot (above_onehot)
  );

  mm_prio_enc #(
      .WIDTH(BUCKETS)
  ) u_wrapped_enc (
      .request(nonempty_q),
      .valid  (any_comb),
      .index  (wrapped_index),
      .onehot (wrapped_onehot)
  );

  mm_prio_enc #(
      .WIDTH(BUCKETS)
  ) u_top_enc (
      .request(above_reversed),
      .valid  (top_valid),
      .index  (top_index),
      .onehot (top_onehot)
  );

  mm_prio_enc #(
      .WIDTH(BUCKETS)
  ) u_below_enc (
      .request(below_reversed),
      .valid  (below_valid),
      .index  (below_index),
      .onehot (below_onehot)
  );

  assign lowest_comb = above_valid ? above_index : wrapped_index;
  assign highest_comb = below_valid ? BUCKET_W'(BUCKETS - 1) - below_index :
      BUCKET_W'(BUCKETS - 1) - top_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any <= 1'b0;
      lowest_bucket <= '0;
      highest_bucket <= '0;
    end else begin
      any <= any_comb && !clear;
      lowest_bucket <= lowest_comb;
      highest_bucket <= highest_comb;
    end
  end

  // BOUNDS
  // The bound RAMs read the lowest and highest bucket in every cycle without a lookup. A lookup
  // takes the read ports for the fill that follows it, and the bounds then hold their last value.
  // The list owners never fill or empty a bucket in the cycle before a lookup, so the value held is
  // still current.
  logic bounds_read;
  logic bounds_fresh_q;
  logic [MM_ERASE_W-1:0] min_rd_data;
  logic [MM_ERASE_W-1:0] max_rd_data;
  logic [MM_ERASE_W-1:0] lowest_erase_q;
  logic [MM_ERASE_W-1:0] highest_erase_q;
  logic fill_fresh;
  logic [MM_ERASE_W-1:0] fill_min;
  logic [MM_ERASE_W-1:0] fill_max;

  assign bounds_read = any_comb && !lookup_valid;

  mm_ram_1r1w #(
      .DEPTH(BUCKETS),
      .WIDTH(MM_ERASE_W),
      .MACRO(1'b1)
  ) u_min_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (bounds_read || lookup_valid),
      .rd_addr(lookup_valid ? lookup_bucket : lowest_comb),
      .rd_data(min_rd_data),
      .wr_en  (fill_valid),
      .wr_addr(fill_bucket),
      .wr_data(fill_min)
  );

  mm_ram_1r1w #(
      .DEPTH(BUCKETS),
      .WIDTH(MM_ERASE_W),
      .MACRO(1'b1)
  ) u_max_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (bounds_read || lookup_valid),
      .rd_addr(lookup_valid ? lookup_bucket : highest_comb),
      .rd_data(max_rd_data),
      .wr_en  (fill_valid),
      .wr_addr(fill_bucket),
      .wr_data(fill_max)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bounds_fresh_q  <= 1'b0;
      lowest_erase_q  <= '0;
      highest_erase_q <= '0;
    end else begin
      bounds_fresh_q  <= bounds_read;
      lowest_erase_q  <= lowest_erase;
      highest_erase_q <= highest_erase;
    end
  end

  assign lowest_erase  = bounds_fresh_q ? min_rd_data : lowest_erase_q;
  assign highest_erase = bounds_fresh_q ? max_rd_data : highest_erase_q;

  // A fill into a non-empty bucket widens the bounds read by the lookup of the cycle before
  assign fill_fresh    = clear || !nonempty_q[fill_bucket];
  assign fill_min = (fill_fresh || fill_erase < min_rd_data) ? fill_erase : min_rd_data;
  assign fill_max = (fill_fresh || fill_erase > max_rd_data) ? fill_erase : max_rd_data;

  // PLACEMENT
  // A count below the lowest moves the base down when the highest bucket still fits within 64 of
  // it. Otherwise counts are clamped into the lowest or the highest bucket, which keeps the lists
  // sound at the cost of order inside those two buckets.
  logic [MM_ERASE_W-1:0] below_distance;
  logic [MM_ERASE_W-1:0] above_distance;
  logic [  BUCKET_W-1:0] highest_offset;

  assign below_distance = lowest_erase - place_erase;
  assign above_distance = place_erase - lowest_erase;
  assign highest_offset = highest_bucket - base_q;

  always_comb begin
    if (!any) begin
      place_bucket = place_erase[BUCKET_W-1:0];
      place_base   = 1'b1;
    end else if (place_erase < lowest_erase) begin
      if (below_distance <= MM_ERASE_W'(BUCKETS - 1) - MM_ERASE_W'(highest_offset)) begin
        place_bucket = base_q - below_distance[BUCKET_W-1:0];
        place_base   = 1'b1;
      end else begin
        place_bucket = base_q;
        place_base   = 1'b0;
      end
    end else if (above_distance > MM_ERASE_W'(BUCKETS - 1)) begin
      place_bucket = base_q + BUCKET_W'(BUCKETS - 1);
      place_base   = 1'b0;
    end else begin
      place_bucket = base_q + above_distance[BUCKET_W-1:0];
      place_base   = 1'b0;
    end
  end

  // LIST STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      base_q <= '0;
    end else begin
      if (clear) begin
        nonempty_q <= '0;
      end
      if (empty_valid) begin
        nonempty_q[empty_bucket] <= 1'b0;
      end
      if (fill_valid) begin
        nonempty_q[fill_bucket] <= 1'b1;
      end
      if (fill_valid && fill_base) begin
        base_q <= fill_bucket;
      end else if (any_comb) begin
        base_q <= lowest_comb;
      end
    end
  end

  // ENDS
  // Heads and tails share a word. A write of one end takes the other from the latest lookup, which
  // the list owners always make on the bucket before they change one end of it.
  logic lookup_answer_q;
  ends_t ends_rd_data;
  ends_t ends_seen_q;
  ends_t ends_base;
  ends_t ends_wr_data;
  logic ends_we;
  logic [BUCKET_W-1:0] ends_wr_bucket;

  assign ends_base = lookup_answer_q ? ends_rd_data : ends_seen_q;
  assign ends_we = head_valid || tail_valid;
  assign ends_wr_bucket = head_valid ? head_bucket : tail_bucket;

  always_comb begin
    ends_wr_data = ends_base;
    if (head_valid) begin
      ends_wr_data.head = head_sb;
    end
    if (tail_valid) begin
      ends_wr_data.tail = tail_sb;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(BUCKETS),
      .WIDTH($bits(ends_t)),
      .MACRO(1'b1)
  ) u_ends_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (lookup_valid),
      .rd_addr(lookup_bucket),
      .rd_data(ends_rd_data),
      .wr_en  (ends_we),
      .wr_addr(ends_wr_bucket),
      .wr_data(ends_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_answer_q <= 1'b0;
    end else begin
      lookup_answer_q <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ends_we) begin
      ends_seen_q <= ends_wr_data;
    end else if (lookup_answer_q) begin
      ends_seen_q <= ends_rd_data;
    end
  end

  assign lookup_head = ends_rd_data.head;
  assign lookup_tail = ends_rd_data.tail;
  assign nonempty = nonempty_q;

endmodule
