// Marks of failed GC reads of one kind, one at a time, from the swap to the journal acknowledge.
module mm_gc_mark
  import mm_pkg::*;
#(
    parameter bit RECORD = 1'b1,  // the mark writes its own journal record once the swap has won
    localparam int unsigned FRAME_INDEX_W = $clog2(MM_GC_FRAMES)
) (
    input logic clk,
    input logic rst_n,

    // FAILED READS
    input  logic                     failed_valid,
    input  logic [FRAME_INDEX_W-1:0] failed_frame,
    output logic                     busy,

    // SWAP
    output logic                     swap_valid,
    input  logic                     swap_ready,
    output logic [FRAME_INDEX_W-1:0] swap_frame,
    output logic                     waiting,       // the swap is out and its answer not back
    input  logic                     answer_valid,
    input  logic                     answer_won,

    // JOURNAL
    output logic record_valid,
    input  logic record_ready,
    input  logic record_ack,

    output logic release_valid,  // the frames of swap_frame are free again
    output logic won_valid       // the swap won, in the cycle after its answer
);

  localparam int unsigned FAILED_COUNT_W = $clog2(MM_GC_FRAMES + 1);

  // FAILED READS
  // Every frame can hold a failed read at once, so the queue never overflows
  logic                      queue_valid;
  logic                      queue_pop;
  logic [ FRAME_INDEX_W-1:0] queue_head;
  logic                      queue_in_ready;
  logic [FAILED_COUNT_W-1:0] queue_count;
  logic                      queue_almost_full;

  mm_fifo #(
      .WIDTH(FRAME_INDEX_W),
      .DEPTH(MM_GC_FRAMES)
  ) u_failed_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (failed_valid),
      .in_ready   (queue_in_ready),
      .in_data    (failed_frame),
      .out_valid  (queue_valid),
      .out_ready  (queue_pop),
      .out_data   (queue_head),
      .count      (queue_count),
      .almost_full(queue_almost_full)
  );

  // STATE
  typedef enum logic [2:0] {
    MARK_IDLE   = 3'd0,
    MARK_SWAP   = 3'd1,
    MARK_WAIT   = 3'd2,
    MARK_RECORD = 3'd3,
    MARK_ACK    = 3'd4
  } mark_state_e;

  mark_state_e                     state_q;
  logic        [FRAME_INDEX_W-1:0] frame_q;

  assign queue_pop = (state_q == MARK_IDLE) && queue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MARK_IDLE;
    end else begin
      unique case (state_q)
        MARK_IDLE: begin
          if (queue_pop) begin
            state_q <= MARK_SWAP;
          end
        end
        MARK_SWAP: begin
          if (swap_ready) begin
            state_q <= MARK_WAIT;
          end
        end
        MARK_WAIT: begin
          if (answer_valid) begin
            state_q <= (answer_won && RECORD) ? MARK_RECORD : MARK_IDLE;
          end
        end
        MARK_RECORD: begin
          if (record_ready) begin
            state_q <= MARK_ACK;
          end
        end
        MARK_ACK: begin
          if (record_ack) begin
            state_q <= MARK_IDLE;
          end
        end
        default: state_q <= MARK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (queue_pop) begin
      frame_q <= queue_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      won_valid <= 1'b0;
    end else begin
      won_valid <= (state_q == MARK_WAIT) && answer_valid && answer_won;
    end
  end

  // OUTPUTS
  assign busy = queue_valid || (state_q != MARK_IDLE);
  assign swap_valid = state_q == MARK_SWAP;
  assign swap_frame = frame_q;
  assign waiting = state_q == MARK_WAIT;
  assign record_valid = state_q == MARK_RECORD;
  assign release_valid = ((state_q == MARK_WAIT) && answer_valid && !(answer_won && RECORD)) ||
      ((state_q == MARK_ACK) && record_ack);

  // UNUSED
  logic unused_queue;
  assign unused_queue = ^{queue_in_ready, queue_count, queue_almost_full};

endmodule
