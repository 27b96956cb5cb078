// Summary entry writes of finished program units into the stream summary buffers.
module mm_alloc_summary
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK
) (
    input logic clk,
    input logic rst_n,
    input logic [MM_DRAM_ADDR_W-1:0] summary_base,

    // UNIT SUMMARIES
    input  logic                 job_valid,
    output logic                 job_ready,
    input  alloc_summary_t       job,
    output logic           [1:0] job_count,
    output logic           [3:0] stream_idle,

    // DRAM WRITES
    output logic    alloc_dram_aw_valid,
    input  logic    alloc_dram_aw_ready,
    output dram_a_t alloc_dram_aw,
    output logic    alloc_dram_w_valid,
    input  logic    alloc_dram_w_ready,
    output dram_w_t alloc_dram_w,
    input  logic    dram_alloc_b_valid,
    input  dram_b_t dram_alloc_b
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned SUMMARY_STRIDE = (SUMMARY_BYTES + 4095) / 4096 * 4096;  // whole frames per stream
  localparam int unsigned UNIT_BYTES = UNIT_SLOTS * 4;
  localparam int unsigned UNIT_SHIFT = mm_log2(UNIT_BYTES);
  localparam int unsigned LINE_BYTES = MM_DRAM_DATA_W / 8;
  localparam int unsigned LINE_SHIFT = mm_log2(LINE_BYTES);
  localparam int unsigned BEATS = (UNIT_BYTES >= LINE_BYTES) ? UNIT_BYTES / LINE_BYTES : 1;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned LINE_IDS = LINE_BYTES / 4;
  localparam int unsigned HALF_IDS = LINE_IDS / 2;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned PENDING_W = 16;

  // JOB QUEUE
  logic                 queue_valid;
  logic                 queue_pop;
  alloc_summary_t       queue_head;
  logic           [1:0] queue_count;
  logic                 queue_almost_full;

  mm_fifo #(
      .WIDTH($bits(alloc_summary_t)),
      .DEPTH(2)
  ) u_job_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (job_valid),
      .in_ready   (job_ready),
      .in_data    (job),
      .out_valid  (queue_valid),
      .out_ready  (queue_pop),
      .out_data   (queue_head),
      .count      (queue_count),
      .almost_full(queue_almost_full)
  );

  assign job_count = queue_count;

  // STREAM BUFFER BASES
  logic [MM_DRAM_ADDR_W-1:0] stream_base_q[STREAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        stream_base_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        stream_base_q[stream] <= summary_base +
            MM_DRAM_ADDR_W'(longint'(stream) * longint'(SUMMARY_STRIDE));
      end
    end
  end

  // CURRENT WRITE
  logic                                  aw_pending_q;
  logic                                  w_pending_q;
  logic    [           BEAT_W-1:0]       beat_q;
  dram_a_t                               aw_q;
  logic    [MM_UNIT_SLOTS_MAX-1:0][31:0] ids_q;
  logic                                  upper_half_q;
  logic                                  aw_done;
  logic                                  w_last;
  logic                                  w_done;
  logic    [   MM_DRAM_ADDR_W-1:0]       address;

  assign w_last = beat_q == BEAT_W'(BEATS - 1);
  assign aw_done = !aw_pending_q || alloc_dram_aw_ready;
  assign w_done = !w_pending_q || (alloc_dram_w_ready && w_last);
  assign queue_pop = queue_valid && aw_done && w_done;

  assign address = stream_base_q[queue_head.stream] +
      (MM_DRAM_ADDR_W'(queue_head.unit) << UNIT_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
    end else if (queue_pop) begin
      aw_pending_q <= 1'b1;
    end else if (alloc_dram_aw_ready) begin
      aw_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pending_q <= 1'b0;
      beat_q      <= '0;
    end else if (queue_pop) begin
      w_pending_q <= 1'b1;
      beat_q      <= '0;
    end else if (w_pending_q && alloc_dram_w_ready) begin
      w_pending_q <= !w_last;
      beat_q      <= beat_q + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      aw_q.id      <= MM_DRAM_LID_W'(queue_head.stream);
      aw_q.addr    <= address & ~MM_DRAM_ADDR_W'(LINE_BYTES - 1);
      aw_q.len     <= 8'(BEATS - 1);
      ids_q        <= queue_head.ids;
      upper_half_q <= address[LINE_SHIFT-1];
    end
  end

  // WRITE DATA
  always_comb begin
    alloc_dram_w      = '0;
    alloc_dram_w.last = w_last;
    if (UNIT_BYTES >= LINE_BYTES) begin
      for (int entry = 0; entry < LINE_IDS; entry++) begin
        alloc_dram_w.data[entry*32+:32] = ids_q[(int'(beat_q)*LINE_IDS+entry)%MM_UNIT_SLOTS_MAX];
      end
      alloc_dram_w.strb = '1;
    end else begin
      // A one-plane unit holds half a line, so both halves carry it and the strobes pick one
      for (int entry = 0; entry < LINE_IDS; entry++) begin
        alloc_dram_w.data[entry*32+:32] = ids_q[entry%HALF_IDS];
      end
      for (int lane = 0; lane < MM_DRAM_STRB_W; lane++) begin
        alloc_dram_w.strb[lane] = (lane >= MM_DRAM_STRB_W / 2) == upper_half_q;
      end
    end
  end

  assign alloc_dram_aw_valid = aw_pending_q;
  assign alloc_dram_aw       = aw_q;
  assign alloc_dram_w_valid  = w_pending_q;

  // WRITES AWAITING THEIR RESPONSE
  logic [PENDING_W-1:0] pending_q       [STREAMS];
  logic [          1:0] response_stream;

  assign response_stream = dram_alloc_b.id[1:0];

  logic [STREAMS-1:0] pending_push;
  logic [STREAMS-1:0] pending_response;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      pending_push[stream] = job_valid && job_ready && (job.stream == stream_e'(stream));
      pending_response[stream] = dram_alloc_b_valid && (response_stream == 2'(stream));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        pending_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (pending_push[stream] && !pending_response[stream]) begin
          pending_q[stream] <= pending_q[stream] + PENDING_W'(1);
        end else if (pending_response[stream] && !pending_push[stream]) begin
          pending_q[stream] <= pending_q[stream] - PENDING_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_idle[stream] = pending_q[stream] == '0;
    end
  end

  // UNUSED RESPONSE FIELDS
  logic unused_inputs;
  assign unused_inputs = ^{queue_almost_full, dram_alloc_b.id[MM_DRAM_LID_W-1:2],
      dram_alloc_b.resp};

endmodule
