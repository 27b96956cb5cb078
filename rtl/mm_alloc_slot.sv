// Slot ids of the open units, with the registered slot write and summary job of each placement.
module mm_alloc_slot
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    localparam int unsigned FILL_W = MM_BEAT_W + 1,
    localparam int unsigned UNIT_W = mm_log2(PAGES_PER_BLOCK) + mm_log2(CHANNELS * WAYS),
    localparam int unsigned SLOT_ADDR_W = MM_PROG_W + mm_log2(PLANES) + MM_SLOT_W,
    localparam int unsigned STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Placement
    input logic        [STREAMS-1:0]             stream_place,
    input logic        [STREAMS-1:0][      31:0] stream_id,
    input logic        [STREAMS-1:0][FILL_W-1:0] stream_slot,
    input prog_id_t    [STREAMS-1:0]             stream_prog,
    input logic                                  place,
    input alloc_slot_t                           place_record,
    input logic                                  place_relocate,
    input ppa_t                                  place_old_ppa,
    input ring_epoch_t                           place_epoch,

    // Slot write stage
    output logic                          slot_write_q,
    output logic        [SLOT_ADDR_W-1:0] slot_write_addr_q,
    output alloc_slot_t                   slot_write_data_q,
    output logic                          slot_write_gc_q,
    output ppa_t                          slot_write_old_ppa_q,
    output ring_epoch_t                   slot_write_epoch_q,

    // Finished unit
    input logic                 finalize,
    input stream_e              final_stream,
    input logic    [FILL_W-1:0] final_fill,
    input logic    [UNIT_W-1:0] final_unit,
    input logic    [       3:0] final_planes,

    // Summary stage
    input  logic           [        3:0] summary_idle,
    input  logic           [        1:0] summary_count,
    output logic                         summary_push,
    output alloc_summary_t               summary_job,
    output logic                         summary_room,
    output logic           [STREAMS-1:0] summary_quiet
);

  localparam int unsigned SLOT_INDEX_W = mm_log2(PLANES) + MM_SLOT_W;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned SUMMARY_DEPTH = 2;  // jobs the summary queue of mm_alloc_summary holds

  // SLOT IDS
  // Each stream decodes its entry writes from its own fill, so the late action choice only enables
  // them
  logic [31:0] ids_q[STREAMS][UNIT_SLOTS];
  logic [STREAMS-1:0][UNIT_SLOTS-1:0] stream_entry;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int entry = 0; entry < UNIT_SLOTS; entry++) begin
        if (stream == int'(STREAM_MAP)) begin
          stream_entry[stream][entry] = (FILL_W'(entry) >= stream_slot[stream]) &&
              (FILL_W'(entry) < stream_slot[stream] + FILL_W'(MM_SLOTS_PER_PAGE));
        end else begin
          stream_entry[stream][entry] = FILL_W'(entry) == stream_slot[stream];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int entry = 0; entry < UNIT_SLOTS; entry++) begin
        if (stream_place[stream] && stream_entry[stream][entry]) begin
          ids_q[stream][entry] <= stream_id[stream];
        end
      end
    end
  end

  // SLOT WRITE STAGE
  // A placed slot is registered before the slot tables, whose address pins span every tile. The
  // address is formed for every stream from flops, and the late choice only picks one. No beat reads
  // the slot before its unit, registered in the same way, reaches the issue queue.
  logic [SLOT_ADDR_W-1:0] slot_write_addr;

  always_comb begin
    slot_write_addr = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (stream_place[stream]) begin
        slot_write_addr = slot_write_addr |
            {stream_prog[stream], stream_slot[stream][SLOT_INDEX_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_write_q <= 1'b0;
    end else begin
      slot_write_q <= place;
    end
  end

  // Loaded in every cycle, because place is too late to serve as their enable
  always_ff @(posedge clk) begin
    slot_write_addr_q    <= slot_write_addr;
    slot_write_data_q    <= place_record;
    slot_write_gc_q      <= place_relocate;
    slot_write_old_ppa_q <= place_old_ppa;
    slot_write_epoch_q   <= place_epoch;
  end

  // SUMMARY STAGE
  // The summary entries of a finished unit are read from ids_q one cycle later, once the placement
  // that completed it is written there, so the late placement choice does not reach the summary
  // job. Slots past the fill are pads, and their entries read all ones. A stream is not idle while
  // its job waits here, and the summary queue keeps a place for the job.
  logic                                  summary_stage_q;
  stream_e                               summary_stream_q;
  logic    [           FILL_W-1:0]       summary_fill_q;
  logic    [           UNIT_W-1:0]       summary_unit_q;
  logic    [                  3:0]       summary_planes_q;
  logic    [MM_UNIT_SLOTS_MAX-1:0][31:0] summary_ids;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_stage_q <= 1'b0;
    end else begin
      summary_stage_q <= finalize;
    end
  end

  // Loaded in every cycle, because finalize is too late to serve as their enable
  always_ff @(posedge clk) begin
    summary_stream_q <= final_stream;
    summary_fill_q   <= final_fill;
    summary_unit_q   <= final_unit;
    summary_planes_q <= final_planes;
  end

  always_comb begin
    summary_ids = '1;
    for (int entry = 0; entry < UNIT_SLOTS; entry++) begin
      if ((FILL_W'(entry) < summary_fill_q) && summary_planes_q[entry/MM_SLOTS_PER_PAGE]) begin
        summary_ids[entry] = ids_q[summary_stream_q][entry];
      end
    end
  end

  assign summary_push = summary_stage_q;
  assign summary_job = '{
          stream: summary_stream_q,
          unit: (MM_PAGE_W + MM_DIE_W)'(summary_unit_q),
          ids: summary_ids
      };
  assign summary_room = 32'(summary_count) + 32'(summary_stage_q) < SUMMARY_DEPTH;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      summary_quiet[stream] = summary_idle[stream] &&
          !(summary_stage_q && (summary_stream_q == stream_e'(stream)));
    end
  end

endmodule
