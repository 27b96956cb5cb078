// Pad requests of the open units after a flush, a timeout or a stuck oldest ring epoch.
module mm_alloc_pad
  import mm_pkg::*;
#(
    localparam int unsigned FILL_W = MM_BEAT_W + 1,
    localparam int unsigned INPUT_COUNT_W = $clog2(MM_ALLOC_CREDITS + 1),
    localparam int unsigned RING_COUNT_W = 32,
    localparam int unsigned STREAMS = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] pad_timeout,
    input logic [ 1:0] gc_alloc_moving, // relocations on their way to the GC and map streams

    // Host page queue
    input logic                     cmd_alloc_flush,
    input logic                     input_push,
    input logic                     input_pop,
    input logic [INPUT_COUNT_W-1:0] input_count,

    // Ring epochs
    output ring_epoch_t  alloc_cmd_ring_epoch,
    input  logic         cmd_alloc_accept_valid,
    input  ring_accept_t cmd_alloc_accept,
    input  logic         host_release_valid,
    input  ring_epoch_t  host_release_epoch,

    // Placements and finished units
    input logic        [STREAMS-1:0][FILL_W-1:0] stream_fill,
    input logic                                  finalize,
    input stream_e                               final_stream,
    input logic                                  place,
    input stream_e                               place_stream,
    input logic                                  place_new_unit,
    input logic                                  act_host,
    input stream_e                               host_stream,
    input ring_epoch_t                           host_epoch,
    input logic                                  act_replay,
    input stream_e                               replay_stream,
    input ring_epoch_t                           replay_epoch,

    output logic [STREAMS-1:0] pad_request,
    output logic [STREAMS-1:0] timed_out,
    output logic [STREAMS-1:0] ring_due,

    // Release counts for the bound checker
    output logic                    release_valid,
    output logic [RING_COUNT_W-1:0] release_count
);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned HOST_STREAMS = 2;
  localparam int unsigned PARTIAL_W = FILL_W + 1;  // epoch slots in both partial host units
  localparam logic [TIMER_W-1:0] RING_WAIT = TIMER_W'(64);  // cycles a unit waits for company

  // FLUSH
  // A flush pads only after the pages queued ahead of it have been placed.
  logic                     flush_pending_q;
  logic [INPUT_COUNT_W-1:0] flush_remaining_q;
  logic                     flush_trigger;
  logic [INPUT_COUNT_W-1:0] input_count_next;

  assign input_count_next = input_count + INPUT_COUNT_W'(input_push) - INPUT_COUNT_W'(input_pop);
  assign flush_trigger = flush_pending_q && (flush_remaining_q == '0) && !cmd_alloc_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q   <= 1'b0;
      flush_remaining_q <= '0;
    end else if (cmd_alloc_flush) begin
      flush_pending_q   <= 1'b1;
      flush_remaining_q <= input_count_next;
    end else if (flush_trigger) begin
      flush_pending_q <= 1'b0;
    end else if (flush_pending_q && input_pop) begin
      flush_remaining_q <= flush_remaining_q - INPUT_COUNT_W'(1);
    end
  end

  // RELOCATING STREAMS
  // A GC or map unit is not padded while relocations of its victim are on their way, because
  // those would fill it. Otherwise a short PAD_TIMEOUT pads nearly every relocated slot into a
  // unit of its own, and GC then writes more than a victim frees.
  logic [STREAMS-1:0] relocating;

  always_comb begin
    relocating = '0;
    relocating[STREAM_GC] = gc_alloc_moving[0];
    relocating[STREAM_MAP] = gc_alloc_moving[1];
  end

  // PAD TIMEOUT
  // The timeout compare is registered to keep it off the action choice path, so a pad can come
  // one cycle late. It is cleared with the timer because it still shows the previous unit.
  logic [TIMER_W-1:0] timer_q     [STREAMS];
  logic [STREAMS-1:0] timed_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        timer_q[stream] <= '0;
      end
      timed_out_q <= '0;
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (place && place_new_unit && (place_stream == stream_e'(stream))) begin
          timer_q[stream]     <= '0;
          timed_out_q[stream] <= 1'b0;
        end else begin
          if ((stream_fill[stream] != '0) && (timer_q[stream] != '1)) begin
            timer_q[stream] <= timer_q[stream] + TIMER_W'(1);
          end
          timed_out_q[stream] <= (stream_fill[stream] != '0) && (timer_q[stream] >= pad_timeout) &&
              !relocating[stream];
        end
      end
    end
  end

  assign timed_out = timed_out_q;

  // FLUSH PADS
  logic [STREAMS-1:0] fill_next_nonzero;
  logic [STREAMS-1:0] pad_request_q;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      fill_next_nonzero[stream] = stream_fill[stream] != '0;
      if (finalize && (final_stream == stream_e'(stream))) begin
        fill_next_nonzero[stream] = 1'b0;
      end else if (place && (place_stream == stream_e'(stream))) begin
        fill_next_nonzero[stream] = 1'b1;
      end
    end
  end

  // A flush leaves the GC stream to the pad timeout, because its slots hold no write-buffer slot
  // that the front end waits for.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_request_q <= '0;
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (flush_trigger && (stream != int'(STREAM_GC))) begin
          pad_request_q[stream] <= fill_next_nonzero[stream];
        end else if (finalize && (final_stream == stream_e'(stream))) begin
          pad_request_q[stream] <= 1'b0;
        end
      end
    end
  end

  // A flush pad of the map stream waits for the relocations too
  assign pad_request = pad_request_q & ~relocating;

  // OLDEST UNRELEASED SLOT
  // Each write command is counted in the ring epoch that was current when mm_cmd accepted it, until
  // every slot of it has been released. Writes arrive in ring order, so the oldest epoch with a
  // count holds the oldest unreleased slot. When all its slots left sit in partly filled host
  // units, only a pad can release them, and those units are padded after a short wait.
  ring_epoch_t                      ring_current_q;
  ring_epoch_t                      ring_next;
  logic                             ring_advance;
  logic        [  RING_COUNT_W-1:0] ring_count_q      [MM_RING_EPOCHS];
  logic        [        FILL_W-1:0] partial_q         [  HOST_STREAMS] [MM_RING_EPOCHS];
  logic                             release_valid_q;
  ring_epoch_t                      release_epoch_q;
  logic        [MM_RING_EPOCHS-1:0] ring_live_q;
  logic        [MM_RING_EPOCHS-1:0] ring_stuck_q;
  ring_epoch_t                      ring_oldest;
  logic                             ring_oldest_valid;
  logic        [       STREAMS-1:0] ring_due_q;

  assign alloc_cmd_ring_epoch = ring_current_q;
  assign ring_next = ring_current_q + ring_epoch_t'(1);

  // An epoch is reused only once it has drained, and a write tagged with it reaches this point at
  // most one cycle after it was tagged, which is less than the three advances a reuse needs.
  assign ring_advance = cmd_alloc_accept_valid && (ring_count_q[ring_next] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_current_q <= '0;
    end else if (ring_advance) begin
      ring_current_q <= ring_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= host_release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (host_release_valid) begin
      release_epoch_q <= host_release_epoch;
    end
  end

  assign release_valid = release_valid_q;
  assign release_count = ring_count_q[release_epoch_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int epoch = 0; epoch < MM_RING_EPOCHS; epoch++) begin
        ring_count_q[epoch] <= '0;
      end
    end else begin
      for (int epoch = 0; epoch < MM_RING_EPOCHS; epoch++) begin
        logic accept_hit;
        logic release_hit;
        accept_hit  = cmd_alloc_accept_valid && (cmd_alloc_accept.epoch == ring_epoch_t'(epoch));
        release_hit = release_valid_q && (release_epoch_q == ring_epoch_t'(epoch));
        if (accept_hit || release_hit) begin
          ring_count_q[epoch] <= ring_count_q[epoch] +
              (accept_hit ? RING_COUNT_W'(cmd_alloc_accept.pages) : '0) - RING_COUNT_W'(release_hit);
        end
      end
    end
  end

  // Slots of each epoch in the partly filled host units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < HOST_STREAMS; stream++) begin
        for (int epoch = 0; epoch < MM_RING_EPOCHS; epoch++) begin
          partial_q[stream][epoch] <= '0;
        end
      end
    end else begin
      for (int stream = 0; stream < HOST_STREAMS; stream++) begin
        for (int epoch = 0; epoch < MM_RING_EPOCHS; epoch++) begin
          if (finalize && (final_stream == stream_e'(stream))) begin
            partial_q[stream][epoch] <= '0;
          end else if ((act_host && (host_stream == stream_e'(stream)) &&
                        (host_epoch == ring_epoch_t'(epoch))) ||
                       (act_replay && (replay_stream == stream_e'(stream)) &&
                        (replay_epoch == ring_epoch_t'(epoch)))) begin
            partial_q[stream][epoch] <= partial_q[stream][epoch] + FILL_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_live_q  <= '0;
      ring_stuck_q <= '0;
    end else begin
      for (int epoch = 0; epoch < MM_RING_EPOCHS; epoch++) begin
        ring_live_q[epoch] <= ring_count_q[epoch] != '0;
        ring_stuck_q[epoch] <= ring_count_q[epoch] == RING_COUNT_W'(
            PARTIAL_W'(partial_q[0][epoch]) + PARTIAL_W'(partial_q[1][epoch]));
      end
    end
  end

  // Epochs age from the one after the current, so the last live one found is the oldest
  always_comb begin
    ring_oldest = ring_current_q;
    ring_oldest_valid = 1'b0;
    for (int step = MM_RING_EPOCHS; step > 0; step--) begin
      if (ring_live_q[ring_current_q+ring_epoch_t'(step)]) begin
        ring_oldest = ring_current_q + ring_epoch_t'(step);
        ring_oldest_valid = 1'b1;
      end
    end
  end

  // Cleared with the unit, like the timeout, because the flags still describe the previous unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_due_q <= '0;
    end else begin
      ring_due_q <= '0;
      for (int stream = 0; stream < HOST_STREAMS; stream++) begin
        if ((finalize && (final_stream == stream_e'(stream))) ||
            (place && place_new_unit && (place_stream == stream_e'(stream)))) begin
          ring_due_q[stream] <= 1'b0;
        end else begin
          ring_due_q[stream] <= ring_oldest_valid && ring_stuck_q[ring_oldest] &&
              (partial_q[stream][ring_oldest] != '0) && (timer_q[stream] >= RING_WAIT);
        end
      end
    end
  end

  assign ring_due = ring_due_q;

endmodule
