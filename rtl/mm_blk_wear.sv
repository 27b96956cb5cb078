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
    output logic [      SB_W-1:0] head          [BUCKETS],
    output logic [      SB_W-1:0] tail          [BUCKETS],
    output logic [   BUCKETS-1:0] nonempty,
    // Registered summary, one cycle behind the lists
    output logic                  any,
    output logic [  BUCKET_W-1:0] lowest_bucket,
    output logic [MM_ERASE_W-1:0] lowest_erase,
    output logic [  BUCKET_W-1:0] highest_bucket,
    output logic [MM_ERASE_W-1:0] highest_erase
);

  logic [BUCKETS-1:0] nonempty_q;
  logic [SB_W-1:0] head_q[BUCKETS];
  logic [SB_W-1:0] tail_q[BUCKETS];
  logic [MM_ERASE_W-1:0] min_q[BUCKETS];
  logic [MM_ERASE_W-1:0] max_q[BUCKETS];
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
      lowest_erase <= '0;
      highest_bucket <= '0;
      highest_erase <= '0;
    end else begin
      any <= any_comb && !clear;
      lowest_bucket <= lowest_comb;
      lowest_erase <= min_q[lowest_comb];
      highest_bucket <= highest_comb;
      highest_erase <= max_q[highest_comb];
    end
  end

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

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      if (clear || !nonempty_q[fill_bucket] || fill_erase < min_q[fill_bucket]) begin
        min_q[fill_bucket] <= fill_erase;
      end
      if (clear || !nonempty_q[fill_bucket] || fill_erase > max_q[fill_bucket]) begin
        max_q[fill_bucket] <= fill_erase;
      end
    end
    if (head_valid) begin
      head_q[head_bucket] <= head_sb;
    end
    if (tail_valid) begin
      tail_q[tail_bucket] <= tail_sb;
    end
  end

  assign head = head_q;
  assign tail = tail_q;
  assign nonempty = nonempty_q;

endmodule
