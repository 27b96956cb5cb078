// Die choice of the scheduler, with the class each die serves next and the GC throttle.
module mm_sched_pick
  import mm_pkg::*;
#(
    parameter int unsigned DIES = MM_CHANNELS * MM_WAYS,
    localparam int unsigned DIE_INDEX_W = (DIES > 1) ? $clog2(DIES) : 1,
    localparam int unsigned CLASSES = 1 << MM_SCHED_CLASS_W
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_SB_W:0] free_count,
    input logic [MM_SB_W:0] free_low,
    input logic [MM_SB_W:0] free_critical,

    // Die state
    input logic [DIES*CLASSES-1:0] nonempty,
    input logic [        DIES-1:0] under_cap,
    input logic [        DIES-1:0] locked,
    input logic [        DIES-1:0] program_held,
    input logic                    read_slot_free,
    input logic                    program_slot_free,

    // Pick
    output logic                   grant_valid,
    output logic [       DIES-1:0] grant,
    output logic [DIE_INDEX_W-1:0] grant_index,

    // Dequeue of the die picked a cycle earlier
    input  logic                           dequeue_valid,
    input  logic         [DIE_INDEX_W-1:0] dequeue_die,
    input  logic         [       DIES-1:0] dequeue_lock,
    output sched_class_e                   dequeue_class
);

  localparam int unsigned SHARE_W = 4;  // GC share of contended slots in eighths, 2 to 8
  localparam int unsigned TURN_W = 3;

  // GC SHARE
  // The watermarks and the free count are registered first, so the midpoint add and the
  // compares sit in separate stages. The share follows the free count two cycles late.
  logic [  MM_SB_W:0] free_count_q;
  logic [  MM_SB_W:0] free_low_q;
  logic [  MM_SB_W:0] free_critical_q;
  logic [  MM_SB_W:0] midpoint_q;
  logic [MM_SB_W+1:0] watermark_sum;
  logic [SHARE_W-1:0] gc_share_q;

  assign watermark_sum = {1'b0, free_low} + {1'b0, free_critical};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q    <= '0;
      free_low_q      <= '0;
      free_critical_q <= '0;
      midpoint_q      <= '0;
      gc_share_q      <= SHARE_W'(8);
    end else begin
      free_count_q    <= free_count;
      free_low_q      <= free_low;
      free_critical_q <= free_critical;
      midpoint_q      <= (MM_SB_W + 1)'(watermark_sum >> 1);
      if (free_count_q <= free_critical_q) begin
        gc_share_q <= SHARE_W'(8);
      end else if (free_count_q > free_low_q) begin
        gc_share_q <= SHARE_W'(2);
      end else if (free_count_q >= midpoint_q) begin
        gc_share_q <= SHARE_W'(4);
      end else begin
        gc_share_q <= SHARE_W'(6);
      end
    end
  end

  // CLASS OF EACH DIE
  // Eligibility is registered a cycle ahead of the pick. A picked die stays locked while its
  // dequeue is in the three stages that follow, which covers every update the stale copy misses.
  logic [DIES-1:0] die_ready_q;
  logic [DIES-1:0] die_read_q;
  logic [DIES-1:0] die_contended_q;
  logic [DIES-1:0] die_class_q[MM_SCHED_CLASS_W];
  logic [DIES-1:0] die_request;
  logic dequeue_contended;

  for (genvar die = 0; die < DIES; die++) begin : g_die
    logic map_read;
    logic host_read;
    logic gc_read;
    logic map_program;
    logic host_program;
    logic gc_program;
    logic erase;
    logic gc_work;
    logic gc_turn;
    logic contended;
    logic gc_read_next_q;  // host and GC reads both wait: the GC read goes first
    logic [TURN_W-1:0] turn_q;  // position in the pattern of eight contended slots
    logic [TURN_W-1:0] turn_reversed;
    sched_class_e gc_class;
    sched_class_e next_class;

    assign map_read     = nonempty[die*CLASSES+int'(SCHED_MAP_READ)];
    assign host_read    = nonempty[die*CLASSES+int'(SCHED_HOST_READ)];
    assign gc_read      = nonempty[die*CLASSES+int'(SCHED_GC_READ)];
    assign map_program  = nonempty[die*CLASSES+int'(SCHED_MAP_PROGRAM)];
    assign host_program = nonempty[die*CLASSES+int'(SCHED_HOST_PROGRAM)];
    assign gc_program   = nonempty[die*CLASSES+int'(SCHED_GC_PROGRAM)];
    assign erase        = nonempty[die*CLASSES+int'(SCHED_ERASE)];
    assign gc_work      = gc_program || erase;
    assign gc_class     = erase ? SCHED_ERASE : SCHED_GC_PROGRAM;

    // Slot k of eight goes to GC when its bit-reversed index is below the share, which spreads
    // the GC slots evenly over the pattern.
    for (genvar turn_bit = 0; turn_bit < TURN_W; turn_bit++) begin : g_reverse
      assign turn_reversed[turn_bit] = turn_q[TURN_W-1-turn_bit];
    end

    assign gc_turn = {1'b0, turn_reversed} < gc_share_q;
    assign contended = !map_read && !host_read && !gc_read && !map_program && host_program &&
        gc_work;

    always_comb begin
      if (map_read) begin
        next_class = SCHED_MAP_READ;
      end else if (host_read && gc_read) begin
        next_class = gc_read_next_q ? SCHED_GC_READ : SCHED_HOST_READ;
      end else if (host_read) begin
        next_class = SCHED_HOST_READ;
      end else if (gc_read) begin
        next_class = SCHED_GC_READ;
      end else if (map_program) begin
        next_class = SCHED_MAP_PROGRAM;
      end else if (host_program && (!gc_work || !gc_turn)) begin
        next_class = SCHED_HOST_PROGRAM;
      end else begin
        next_class = gc_class;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        die_ready_q[die]     <= 1'b0;
        die_read_q[die]      <= 1'b0;
        die_contended_q[die] <= 1'b0;
      end else begin
        die_ready_q[die] <= under_cap[die] && (|nonempty[die*CLASSES+:CLASSES]);
        die_read_q[die] <= map_read || host_read || gc_read;
        die_contended_q[die] <= contended;
      end
    end

    for (genvar class_bit = 0; class_bit < MM_SCHED_CLASS_W; class_bit++) begin : g_class_bit
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_class_q[class_bit][die] <= 1'b0;
        end else begin
          die_class_q[class_bit][die] <= next_class[class_bit];
        end
      end
    end

    // Turns move at the dequeue, which is two cycles before the die can be picked again
    logic dequeued;

    assign dequeued = dequeue_valid && (dequeue_die == DIE_INDEX_W'(die));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gc_read_next_q <= 1'b0;
        turn_q         <= '0;
      end else begin
        if (dequeued && (dequeue_class inside {SCHED_HOST_READ, SCHED_GC_READ})) begin
          gc_read_next_q <= dequeue_class == SCHED_HOST_READ;
        end
        if (dequeued && dequeue_contended) begin
          turn_q <= turn_q + TURN_W'(1);
        end
      end
    end
  end

  // An erase leaves as one beat like a read, but is picked as a program, because a die that waits
  // on an erase can still turn to a map or host program before its class is fixed. A die whose
  // last program still waits for its block lookup is picked for reads only.
  assign die_request = die_ready_q & ~locked & {DIES{read_slot_free}} &
      (die_read_q | ({DIES{program_slot_free}} & ~program_held));

  // The class comes from the copy registered in the pick cycle. Lists only fill between the pick
  // and this cycle, so a die picked for a read still serves a read, and a die picked for anything
  // else had both slot kinds free.
  for (genvar class_bit = 0; class_bit < MM_SCHED_CLASS_W; class_bit++) begin : g_dequeue_class
    assign dequeue_class[class_bit] = |(dequeue_lock & die_class_q[class_bit]);
  end

  assign dequeue_contended = |(dequeue_lock & die_contended_q);

  // ROTATING PRIORITY
  // Dies above the last pick win first. The pointer follows the pick two cycles late, which is
  // harmless because the picked die is locked for three cycles anyway, and it keeps the mask
  // update off the pick path. The first set bit uses a parallel prefix rather than a subtract.
  logic [DIES-1:0] rotate_mask_q;
  logic [DIES-1:0] masked_request;
  logic [DIES-1:0] masked_first;
  logic [DIES-1:0] plain_first;

  function automatic logic [DIES-1:0] first_set(logic [DIES-1:0] request);
    logic [DIES-1:0] below;
    below = request << 1;
    for (int span = 1; span < DIES; span = span * 2) begin
      below = below | (below << span);
    end
    return request & ~below;
  endfunction

  assign masked_request = die_request & rotate_mask_q;
  assign masked_first   = first_set(masked_request);
  assign plain_first    = first_set(die_request);
  assign grant_valid    = |die_request;
  assign grant          = (|masked_request) ? masked_first : plain_first;

  // Each index bit is an OR over the dies that have it set, so the encoder is a balanced tree
  for (genvar index_bit = 0; index_bit < DIE_INDEX_W; index_bit++) begin : g_grant_index
    logic [DIES-1:0] dies_with_bit;

    for (genvar die = 0; die < DIES; die++) begin : g_die
      assign dies_with_bit[die] = ((die >> index_bit) & 1) == 1;
    end

    assign grant_index[index_bit] = |(grant & dies_with_bit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_mask_q <= '0;
    end else if (dequeue_valid) begin
      for (int die = 0; die < DIES; die++) begin
        rotate_mask_q[die] <= DIE_INDEX_W'(die) > dequeue_die;
      end
    end
  end

endmodule
