// Superblock valid counts and tracking states, updated in one in-order pipeline.
module mm_blk_count
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned QUEUE_COUNT_W = 6,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        hold,
    input  logic                        sweep_start,
    output logic                        sweep_done,
    output logic                        idle,
    // Deltas split into single operations
    output logic                        delta_allow,
    input  logic                        delta_issue,
    input  logic    [         SB_W-1:0] delta_sb,
    input  logic                        delta_dec,
    input  logic    [              2:0] delta_amount,
    input  logic    [QUEUE_COUNT_W-1:0] xlt_queued,
    input  logic                        xlt_pop,
    input  logic                        xlt_push,
    input  logic    [QUEUE_COUNT_W-1:0] gtd_queued,
    input  logic                        gtd_pop,
    input  logic                        gtd_push,
    // Closes forwarded by the pool
    input  logic                        close_valid,
    output logic                        close_ready,
    input  logic    [         SB_W-1:0] close_sb,
    input  stream_e                     close_stream,
    input  logic    [   MM_ERASE_W-1:0] close_erase,
    // Superblocks set by the load after a rebuild
    input  logic                        load_valid,
    output logic                        load_ready,
    input  logic    [         SB_W-1:0] load_sb,
    input  logic                        load_closed,
    input  stream_e                     load_stream,
    input  logic    [   MM_ERASE_W-1:0] load_erase,
    input  logic    [ MM_SBCOUNT_W-1:0] load_count,
    // Victim marking
    input  logic                        pick_hold,
    input  logic                        victim_valid,
    output logic                        victim_ready,
    input  logic    [         SB_W-1:0] victim_sb,
    output logic                        victim_done,
    output stream_e                     victim_stream,
    output logic    [ MM_SBCOUNT_W-1:0] victim_count,
    output logic    [              7:0] victim_bucket,
    output logic    [   MM_ERASE_W-1:0] victim_erase,
    // Clears and erases from mm_gc
    input  logic                        gc_blk_clear_valid,
    output logic                        gc_blk_clear_ready,
    input  sb_t                         gc_blk_clear,
    input  logic                        erase_valid,
    output logic                        erase_ready,
    input  logic    [         SB_W-1:0] erase_sb,
    output logic                        erase_done,
    output logic    [   MM_ERASE_W-1:0] erase_count,
    // Bucket events
    output logic                        event_valid,
    output logic                        event_link,
    output logic    [         SB_W-1:0] event_sb,
    output logic                        event_map,
    output logic    [              7:0] event_from,
    output logic    [              7:0] event_to,
    output logic    [   MM_ERASE_W-1:0] event_erase,
    input  logic                        event_afull,
    output logic                        blk_gc_zero_valid,
    output sb_t                         blk_gc_zero
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned SB_SLOTS = PAGES_PER_BLOCK * DIES * PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned SB_SLOTS_W = mm_log2(SB_SLOTS);
  localparam int unsigned BUCKET_SHIFT = (SB_SLOTS_W > 8) ? SB_SLOTS_W - 8 : 0;
  localparam int unsigned COUNT_W = MM_SBCOUNT_W;

  // A superblock is tracked from its close until its erase
  typedef enum logic [1:0] {
    TRACK_NONE,
    TRACK_CLOSED,
    TRACK_VICTIM
  } track_e;

  typedef struct packed {
    track_e track;
    stream_e stream;
    logic [MM_ERASE_W-1:0] erase;
    logic [COUNT_W-1:0] count;
  } word_t;

  typedef enum logic [2:0] {
    OP_INC,
    OP_DEC,
    OP_CLOSE,
    OP_VICTIM,
    OP_CLEAR,
    OP_ERASE,
    OP_LOAD
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [SB_W-1:0] sb;
    logic [2:0] amount;
    stream_e stream;
    logic [MM_ERASE_W-1:0] erase;
    logic closed;  // load only
    logic [COUNT_W-1:0] count;  // load only
  } op_t;

  function automatic logic [7:0] count_bucket(logic [COUNT_W-1:0] count);
    logic [COUNT_W-1:0] shifted;
    shifted = count >> BUCKET_SHIFT;
    return (shifted > COUNT_W'(255)) ? 8'd255 : shifted[7:0];
  endfunction

  // Checker flags, watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic count_underflow;
  logic count_overflow;
  logic close_not_free;
  logic victim_not_closed;
  logic erase_not_victim;
  logic clear_out_of_range;
  // verilator lint_on UNUSEDSIGNAL

  // SWEEP
  logic sweeping_q;
  logic [SB_W-1:0] sweep_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweep_start) begin
      sweeping_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == SB_W'(SUPERBLOCKS - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweep_done = !sweeping_q;

  // CLEAR ORDER
  // A clear waits until every delta that sat in the input queues when it was accepted, or arrived
  // in that cycle, has been issued, then goes ahead of the deltas behind them.
  logic clear_pending_q;
  logic [SB_W-1:0] clear_sb_q;
  logic [QUEUE_COUNT_W-1:0] xlt_left_q;
  logic [QUEUE_COUNT_W-1:0] gtd_left_q;
  logic clear_accept;
  logic clear_go;
  logic clear_issue;

  assign gc_blk_clear_ready = !clear_pending_q && !sweeping_q && !hold;
  assign clear_accept = gc_blk_clear_valid && gc_blk_clear_ready;
  assign clear_out_of_range = gc_blk_clear_valid && 32'(gc_blk_clear) >= SUPERBLOCKS;
  assign clear_go = clear_pending_q && xlt_left_q == '0 && gtd_left_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
      xlt_left_q <= '0;
      gtd_left_q <= '0;
    end else if (sweep_start) begin
      clear_pending_q <= 1'b0;
    end else if (clear_accept) begin
      clear_pending_q <= 1'b1;
      xlt_left_q <= xlt_queued - QUEUE_COUNT_W'(xlt_pop) + QUEUE_COUNT_W'(xlt_push);
      gtd_left_q <= gtd_queued - QUEUE_COUNT_W'(gtd_pop) + QUEUE_COUNT_W'(gtd_push);
    end else begin
      if (clear_pending_q && clear_issue) begin
        clear_pending_q <= 1'b0;
      end
      if (xlt_pop && xlt_left_q != '0) begin
        xlt_left_q <= xlt_left_q - 1'b1;
      end
      if (gtd_pop && gtd_left_q != '0) begin
        gtd_left_q <= gtd_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear_accept) begin
      clear_sb_q <= SB_W'(gc_blk_clear);
    end
  end

  // ISSUE
  // Victim marks go first and may pass a pick hold, then clears, erases and closes, then deltas.
  logic open_slot;
  logic issue;
  op_t  op;

  assign open_slot = !sweeping_q && !hold;
  assign victim_ready = open_slot;
  assign clear_issue = open_slot && !pick_hold && clear_go && !victim_valid;
  assign erase_ready = open_slot && !pick_hold && !victim_valid && !clear_go;
  assign close_ready = open_slot && !pick_hold && !victim_valid && !clear_go && !erase_valid &&
      !event_afull;
  assign load_ready = open_slot && !pick_hold && !victim_valid && !clear_go && !erase_valid &&
      !close_valid && !event_afull;
  assign delta_allow = open_slot && !pick_hold && !victim_valid && !clear_go && !erase_valid &&
      !close_valid && !load_valid && !event_afull;

  always_comb begin
    op = '0;
    issue = 1'b1;
    if (victim_valid && victim_ready) begin
      op.kind = OP_VICTIM;
      op.sb   = SB_W'(victim_sb);
    end else if (clear_issue) begin
      op.kind = OP_CLEAR;
      op.sb   = clear_sb_q;
    end else if (erase_valid && erase_ready) begin
      op.kind = OP_ERASE;
      op.sb   = SB_W'(erase_sb);
    end else if (close_valid && close_ready) begin
      op.kind = OP_CLOSE;
      op.sb = SB_W'(close_sb);
      op.stream = close_stream;
      op.erase = close_erase;
    end else if (load_valid && load_ready) begin
      op.kind = OP_LOAD;
      op.sb = load_sb;
      op.stream = load_stream;
      op.erase = load_erase;
      op.closed = load_closed;
      op.count = load_count;
    end else if (delta_issue) begin
      op.kind = delta_dec ? OP_DEC : OP_INC;
      op.sb = SB_W'(delta_sb);
      op.amount = delta_amount;
    end else begin
      issue = 1'b0;
    end
  end

  // PIPELINE
  // Read in s0, capture in s1, update and write in s2. The last two writes are forwarded because the
  // reads of s0 and s1 saw the RAM before them.
  logic valid_s1;
  op_t op_s1;
  logic valid_s2;
  op_t op_s2;
  word_t word_s2;
  logic last_write_valid_q;
  logic [SB_W-1:0] last_write_sb_q;
  word_t last_write_word_q;
  word_t ram_word;
  word_t word_s1;
  word_t new_word_s2;

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH($bits(word_t))
  ) u_count_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (issue),
      .rd_addr(op.sb),
      .rd_data(ram_word),
      .wr_en  (sweeping_q || valid_s2),
      .wr_addr(sweeping_q ? sweep_index_q : op_s2.sb),
      .wr_data(sweeping_q ? '0 : new_word_s2)
  );

  always_comb begin
    if (valid_s2 && op_s2.sb == op_s1.sb) begin
      word_s1 = new_word_s2;
    end else if (last_write_valid_q && last_write_sb_q == op_s1.sb) begin
      word_s1 = last_write_word_q;
    end else begin
      word_s1 = ram_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      last_write_valid_q <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      last_write_valid_q <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_s1 <= op;
    end
    if (valid_s1) begin
      op_s2   <= op_s1;
      word_s2 <= word_s1;
    end
    if (valid_s2) begin
      last_write_sb_q   <= op_s2.sb;
      last_write_word_q <= new_word_s2;
    end
  end

  assign idle = !valid_s1 && !valid_s2;

  // UPDATE
  logic [COUNT_W-1:0] sum_s2;
  logic [COUNT_W-1:0] difference_s2;
  logic victim_s2;
  logic moved_s2;

  assign sum_s2 = word_s2.count + COUNT_W'(op_s2.amount);
  assign difference_s2 = word_s2.count - COUNT_W'(op_s2.amount);
  assign victim_s2 = word_s2.track == TRACK_VICTIM;

  always_comb begin
    new_word_s2 = word_s2;
    unique case (op_s2.kind)
      OP_INC: new_word_s2.count = sum_s2;
      OP_DEC: new_word_s2.count = difference_s2;
      OP_CLOSE: begin
        new_word_s2.track  = TRACK_CLOSED;
        new_word_s2.stream = op_s2.stream;
        new_word_s2.erase  = op_s2.erase;
      end
      OP_VICTIM: new_word_s2.track = TRACK_VICTIM;
      OP_CLEAR: begin
        if (victim_s2) begin
          new_word_s2.count = '0;
        end
      end
      OP_ERASE: begin
        new_word_s2.track = TRACK_NONE;
        new_word_s2.erase = word_s2.erase + 1'b1;
        new_word_s2.count = '0;
      end
      OP_LOAD: begin
        new_word_s2.track  = op_s2.closed ? TRACK_CLOSED : TRACK_NONE;
        new_word_s2.stream = op_s2.stream;
        new_word_s2.erase  = op_s2.erase;
        new_word_s2.count  = op_s2.count;
      end
      default: ;
    endcase
  end

  assign moved_s2 = (op_s2.kind == OP_INC || op_s2.kind == OP_DEC) &&
      word_s2.track == TRACK_CLOSED && count_bucket(
      word_s2.count
  ) != count_bucket(
      new_word_s2.count
  );

  assign count_underflow = valid_s2 && op_s2.kind == OP_DEC && word_s2.count < COUNT_W'(op_s2.amount);
  assign count_overflow = valid_s2 && op_s2.kind == OP_INC &&
      (COUNT_W + 1)'(word_s2.count) + (COUNT_W + 1)'(op_s2.amount) > (COUNT_W + 1)'(SB_SLOTS);
  assign close_not_free = valid_s2 && (op_s2.kind == OP_CLOSE || op_s2.kind == OP_LOAD) &&
      word_s2.track != TRACK_NONE;
  assign victim_not_closed = valid_s2 && op_s2.kind == OP_VICTIM && word_s2.track != TRACK_CLOSED;
  // A released checkpoint superblock is erased without a close, so only a closed superblock that
  // is no victim is flagged here. The superblock checker at the top level covers the rest.
  assign erase_not_victim = valid_s2 && op_s2.kind == OP_ERASE && word_s2.track == TRACK_CLOSED;

  // OUTPUTS
  assign event_valid = valid_s2 && (op_s2.kind == OP_CLOSE || moved_s2 ||
      (op_s2.kind == OP_LOAD && op_s2.closed));
  assign event_link = op_s2.kind == OP_CLOSE || op_s2.kind == OP_LOAD;
  assign event_sb = op_s2.sb;
  assign event_map = new_word_s2.stream == STREAM_MAP;
  assign event_from = count_bucket(word_s2.count);
  assign event_to = count_bucket(new_word_s2.count);
  assign event_erase = new_word_s2.erase;

  assign victim_done = valid_s2 && op_s2.kind == OP_VICTIM;
  assign victim_stream = word_s2.stream;
  assign victim_count = word_s2.count;
  assign victim_bucket = count_bucket(word_s2.count);
  assign victim_erase = word_s2.erase;

  assign erase_done = valid_s2 && op_s2.kind == OP_ERASE;
  assign erase_count = new_word_s2.erase;

  // A victim's count reaching zero, by a decrement or a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_gc_zero_valid <= 1'b0;
    end else begin
      blk_gc_zero_valid <= valid_s2 && victim_s2 && (op_s2.kind == OP_DEC ||
          op_s2.kind == OP_CLEAR) && word_s2.count != '0 && new_word_s2.count == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      blk_gc_zero <= sb_t'(op_s2.sb);
    end
  end

endmodule
