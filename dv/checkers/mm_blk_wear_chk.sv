// Erase-count bucket checks of mm_blk_wear against a flop model of its ends and bounds.
module mm_blk_wear_chk
  import mm_pkg::*;
#(
    parameter int unsigned SB_W = 12,
    parameter int unsigned BUCKETS = 64,
    parameter int unsigned BUCKET_W = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  fill_valid,
    input logic [  BUCKET_W-1:0] fill_bucket,
    input logic [MM_ERASE_W-1:0] fill_erase,
    input logic                  empty_valid,
    input logic                  head_valid,
    input logic [  BUCKET_W-1:0] head_bucket,
    input logic [      SB_W-1:0] head_sb,
    input logic                  tail_valid,
    input logic [  BUCKET_W-1:0] tail_bucket,
    input logic [      SB_W-1:0] tail_sb,
    input logic                  lookup_valid,
    input logic [  BUCKET_W-1:0] lookup_bucket,
    input logic [      SB_W-1:0] lookup_head,
    input logic [      SB_W-1:0] lookup_tail,
    input logic [   BUCKETS-1:0] nonempty,
    input logic [  BUCKET_W-1:0] lowest_comb,
    input logic [  BUCKET_W-1:0] highest_comb,
    input logic                  any,
    input logic [MM_ERASE_W-1:0] lowest_erase,
    input logic [MM_ERASE_W-1:0] highest_erase
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // MODEL
  // The lists and bounds as flop arrays, read without latency
  logic [      SB_W-1:0] model_head       [BUCKETS];
  logic [      SB_W-1:0] model_tail       [BUCKETS];
  logic [MM_ERASE_W-1:0] model_min        [BUCKETS];
  logic [MM_ERASE_W-1:0] model_max        [BUCKETS];
  logic [MM_ERASE_W-1:0] expect_lowest_q;
  logic [MM_ERASE_W-1:0] expect_highest_q;
  logic                  lookup_q;
  logic [  BUCKET_W-1:0] lookup_bucket_q;
  logic                  latest_valid_q;
  logic [  BUCKET_W-1:0] latest_bucket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q       <= 1'b0;
      latest_valid_q <= 1'b0;
    end else begin
      lookup_q <= lookup_valid;
      if (lookup_valid) begin
        latest_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      if (clear || !nonempty[fill_bucket] || fill_erase < model_min[fill_bucket]) begin
        model_min[fill_bucket] <= fill_erase;
      end
      if (clear || !nonempty[fill_bucket] || fill_erase > model_max[fill_bucket]) begin
        model_max[fill_bucket] <= fill_erase;
      end
    end
    if (head_valid) begin
      model_head[head_bucket] <= head_sb;
    end
    if (tail_valid) begin
      model_tail[tail_bucket] <= tail_sb;
    end
    expect_lowest_q  <= model_min[lowest_comb];
    expect_highest_q <= model_max[highest_comb];
    if (lookup_valid) begin
      lookup_bucket_q <= lookup_bucket;
      latest_bucket_q <= lookup_bucket;
    end
  end

  // LOOKUPS
  logic [SB_W-1:0] model_lookup_head;
  logic [SB_W-1:0] model_lookup_tail;

  assign model_lookup_head = model_head[lookup_bucket_q];
  assign model_lookup_tail = model_tail[lookup_bucket_q];

  lookup_head_matches :
  assert property (lookup_q && nonempty[lookup_bucket_q] |-> lookup_head == model_lookup_head)
  else $error("head of bucket %0d read as %0d", lookup_bucket_q, lookup_head);

  lookup_tail_matches :
  assert property (lookup_q && nonempty[lookup_bucket_q] |-> lookup_tail == model_lookup_tail)
  else $error("tail of bucket %0d read as %0d", lookup_bucket_q, lookup_tail);

  // WRITE RULES
  // One end alone is written only on the bucket looked up last, whose other end the RAM word keeps
  ends_same_bucket :
  assert property (head_valid && tail_valid |-> head_bucket == tail_bucket);

  head_alone_after_lookup :
  assert property (head_valid && !tail_valid |-> latest_valid_q && latest_bucket_q == head_bucket);

  tail_alone_after_lookup :
  assert property (tail_valid && !head_valid |-> latest_valid_q && latest_bucket_q == tail_bucket);

  fill_after_lookup :
  assert property (fill_valid && !clear && nonempty[fill_bucket] |->
      lookup_q && lookup_bucket_q == fill_bucket)
  else $error("fill of erase bucket %0d without a lookup of it in the cycle before", fill_bucket);

  // BOUNDS
  // The bounds keep the timing of the flop model, one cycle behind the lists. They hold during a
  // lookup, which is safe only if no bucket changed in the cycle before.
  no_lookup_after_change :
  assert property (fill_valid || empty_valid |=> !lookup_valid);

  lowest_erase_matches :
  assert property (any |-> lowest_erase == expect_lowest_q)
  else $error("lowest erase count %0d, model %0d", lowest_erase, expect_lowest_q);

  highest_erase_matches :
  assert property (any |-> highest_erase == expect_highest_q)
  else $error("highest erase count %0d, model %0d", highest_erase, expect_highest_q);

endmodule
