// Token rule of the rebuild: decides whether a scanned data token takes over the entry of its LPN.
module mm_rebuild_token
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           judge_valid,
    output logic           judge_ready,
    input  rebuild_judge_t judge,

    output logic             verdict_valid,
    input  logic             verdict_ready,
    output rebuild_verdict_t verdict
);

  typedef struct packed {
    ctx_t   ctx;
    ppa_t   slot;
    entry_t entry;
    logic   data;
    logic   entry_empty;
    logic   after_stamp;
    logic   after_trim;
    logic   target_ok;
    logic   target_same;
    logic   target_older;
  } compare_t;

  logic compare_valid_q;
  compare_t compare_q;
  logic verdict_valid_q;
  rebuild_verdict_t verdict_q;
  logic compare_move;
  logic verdict_move;
  logic judge_take;
  logic take_empty;
  logic take_newer;

  assign verdict_move = !verdict_valid_q || verdict_ready;
  assign compare_move = !compare_valid_q || verdict_move;
  assign judge_ready  = compare_move;
  assign judge_take   = judge_valid && judge_ready;

  // VERSION COMPARES
  // An uncorrectable value or a write-buffer index counts as unmapped. A trim or mark must be
  // strictly newer than the token to hold it off, since every version is given out once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else if (compare_move) begin
      compare_valid_q <= judge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (judge_take) begin
      compare_q.ctx <= judge.ctx;
      compare_q.slot <= judge.slot;
      compare_q.entry <= judge.entry;
      compare_q.data <= judge.token.kind == TOKEN_DATA;
      compare_q.entry_empty <= !mm_entry_is_ppa(judge.entry);
      compare_q.after_stamp <= judge.token.version > judge.stamp;
      compare_q.after_trim <= !judge.trim_valid || judge.trim <= judge.token.version;
      compare_q.target_ok <= judge.target_ok;
      compare_q.target_same <= judge.target.kind == TOKEN_DATA && judge.target.id == judge.token.id;
      compare_q.target_older <= judge.target.version < judge.token.version;
    end
  end

  // VERDICT
  assign take_empty = compare_q.data && compare_q.entry_empty && compare_q.after_stamp &&
      compare_q.after_trim;
  assign take_newer = compare_q.data && !compare_q.entry_empty && compare_q.target_ok &&
      (!compare_q.target_same || compare_q.target_older);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
    end else if (verdict_move) begin
      verdict_valid_q <= compare_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q && verdict_move) begin
      verdict_q.ctx <= compare_q.ctx;
      verdict_q.slot <= compare_q.slot;
      verdict_q.entry <= compare_q.entry;
      verdict_q.verdict <= take_empty ? VERDICT_EMPTY : take_newer ? VERDICT_NEWER : VERDICT_KEEP;
    end
  end

  assign verdict_valid = verdict_valid_q;
  assign verdict = verdict_q;

endmodule
