// Slot beats of issued programs, looked up for the scheduler in request order.
module mm_alloc_beat
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    localparam int unsigned SLOT_ADDR_W = MM_PROG_W + mm_log2(PLANES) + MM_SLOT_W
) (
    input logic clk,
    input logic rst_n,
    input logic [MM_DRAM_ADDR_W-1:0] wb_base,
    input logic [MM_DRAM_ADDR_W-1:0] cache_base,
    input logic [MM_DRAM_ADDR_W-1:0] summary_base,

    // PROGRAM TABLE WRITES
    input logic                          slot_write,
    input logic        [SLOT_ADDR_W-1:0] slot_write_addr,
    input alloc_slot_t                   slot_write_data,
    input logic                          slot_write_gc,
    input logic                          unit_write,
    input prog_id_t                      unit_write_addr,
    input alloc_unit_t                   unit_write_data,
    input alloc_kind_e [MM_PROGRAMS-1:0] prog_kind,

    // BEAT LOOKUP
    input  logic           beat_request,
    input  prog_beat_req_t beat_request_data,
    output logic           beat_valid,
    output prog_beat_t     beat_data
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned SLOT_INDEX_W = PLANE_W + MM_SLOT_W;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned SUMMARY_STRIDE = (SUMMARY_BYTES + 4095) / 4096 * 4096;  // whole frames per stream
  localparam int unsigned SUMMARY_FRAMES = SUMMARY_STRIDE / 4096;
  localparam int unsigned UNIT_FLASH_BYTES = UNIT_SLOTS * 4096;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SUMMARY_BYTES + UNIT_FLASH_BYTES - 1) / UNIT_FLASH_BYTES;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned FIRST_SUMMARY_DIE = DIES - SUMMARY_UNITS;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned FRAME_SHIFT = 12;

  // gc marks a relocated slot or map page, whose aux holds its first GC buffer frame
  typedef struct packed {
    alloc_slot_t slot;
    logic        gc;
  } beat_slot_t;

  // STREAM SUMMARY FRAMES
  logic   [MM_DRAM_ADDR_W-1:0] summary_address[STREAMS];
  frame_t                      summary_frame_q[STREAMS];

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      summary_address[stream] = summary_base +
          MM_DRAM_ADDR_W'(longint'(stream) * longint'(SUMMARY_STRIDE));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        summary_frame_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        summary_frame_q[stream] <= summary_address[stream][MM_DRAM_ADDR_W-1:FRAME_SHIFT];
      end
    end
  end

  // TABLE COPIES FOR THE BEAT PATH
  logic                           slot_read_s0;
  logic        [ SLOT_ADDR_W-1:0] slot_read_addr_s0;
  beat_slot_t                     slot_s1;
  alloc_unit_t                    unit_s1;
  alloc_kind_e                    kind_s0;
  logic        [SLOT_INDEX_W-1:0] slot_index_s0;
  beat_slot_t                     slot_write_entry;

  assign slot_read_s0 = beat_request;
  assign kind_s0 = prog_kind[beat_request_data.prog];

  // A map page is stored once per plane page, at its first slot
  always_comb begin
    slot_index_s0 = beat_request_data.beat[SLOT_INDEX_W-1:0];
    if (kind_s0 == ALLOC_KIND_MAP) begin
      slot_index_s0[MM_SLOT_W-1:0] = '0;
    end
  end

  assign slot_read_addr_s0 = {beat_request_data.prog, slot_index_s0};
  assign slot_write_entry  = '{slot: slot_write_data, gc: slot_write_gc};

  // READ REGISTER
  // The request crosses from mm_sched through the kind lookup, so it is registered before it
  // addresses the RAM tiles.
  logic                             slot_read_q;
  logic           [SLOT_ADDR_W-1:0] slot_read_addr_q;
  prog_beat_req_t                   request_q;
  alloc_kind_e                      kind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_read_q <= 1'b0;
    end else begin
      slot_read_q <= slot_read_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_read_s0) begin
      slot_read_addr_q <= slot_read_addr_s0;
      request_q        <= beat_request_data;
      kind_q           <= kind_s0;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(MM_PROGRAMS * UNIT_SLOTS),
      .WIDTH($bits(beat_slot_t))
  ) u_slot_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (slot_read_q),
      .rd_addr(slot_read_addr_q),
      .rd_data(slot_s1),
      .wr_en  (slot_write),
      .wr_addr(slot_write_addr),
      .wr_data(slot_write_entry)
  );

  mm_ram_1r1w #(
      .DEPTH(MM_PROGRAMS),
      .WIDTH($bits(alloc_unit_t))
  ) u_unit_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (slot_read_q),
      .rd_addr(request_q.prog),
      .rd_data(unit_s1),
      .wr_en  (unit_write),
      .wr_addr(unit_write_addr),
      .wr_data(unit_write_data)
  );

  // STAGE 1: TOKEN AND SOURCE TERMS
  logic           valid_s1;
  prog_beat_req_t request_s1;
  alloc_kind_e    kind_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= slot_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_read_q) begin
      request_s1 <= request_q;
      kind_s1    <= kind_q;
    end
  end

  logic                      pad_s1;
  token_t                    token_s1;
  frame_t                    base_s1;
  frame_t                    offset_s1;
  logic   [SLOT_INDEX_W-1:0] beat_index_s1;
  logic   [  MM_PLANE_W-1:0] beat_plane_s1;
  die_t                      summary_unit_s1;
  frame_t                    summary_offset_s1;
  logic                      summary_past_s1;  // slot beyond the summary buffer

  assign beat_index_s1 = request_s1.beat[SLOT_INDEX_W-1:0];
  assign beat_plane_s1 = MM_PLANE_W'(request_s1.beat >> MM_SLOT_W);
  assign summary_unit_s1 = unit_s1.die - die_t'(FIRST_SUMMARY_DIE);
  assign summary_offset_s1 = (frame_t'(summary_unit_s1) << SLOT_INDEX_W) | frame_t'(beat_index_s1);
  assign summary_past_s1 = 32'(summary_offset_s1) >= SUMMARY_FRAMES;

  // The last summary unit can reach past the buffer of S bytes, and those slots are pads
  assign pad_s1 = !unit_s1.planes[beat_plane_s1] || ((kind_s1 == ALLOC_KIND_SUMMARY) ?
      summary_past_s1 : ((MM_BEAT_W + 1)'(beat_index_s1) >= unit_s1.fill));

  always_comb begin
    token_s1  = '{kind: TOKEN_PAD, id: '0, version: '0};
    base_s1   = '0;
    offset_s1 = '0;
    if (!pad_s1) begin
      case (kind_s1)
        ALLOC_KIND_MAP: begin
          token_s1 = '{kind: TOKEN_MAP, id: slot_s1.slot.id, version: slot_s1.slot.version};
          if (slot_s1.gc) begin
            base_s1   = frame_t'(slot_s1.slot.aux);
            offset_s1 = frame_t'(beat_index_s1[MM_SLOT_W-1:0]);
          end else begin
            base_s1 = cache_base[MM_DRAM_ADDR_W-1:FRAME_SHIFT];
            offset_s1 = (frame_t'(slot_s1.slot.aux[MM_CSLOT_W-1:0]) << MM_SLOT_W) |
                frame_t'(beat_index_s1[MM_SLOT_W-1:0]);
          end
        end
        ALLOC_KIND_SUMMARY: begin
          token_s1 = '{
              kind: TOKEN_SUMMARY,
              id: MM_LPN_W'(unit_s1.sb),
              version: (version_t'(summary_unit_s1) << SLOT_INDEX_W) | version_t'(beat_index_s1)
          };
          base_s1 = summary_frame_q[unit_s1.stream];
          offset_s1 = summary_offset_s1;
        end
        default: begin
          token_s1  = '{kind: TOKEN_DATA, id: slot_s1.slot.id, version: slot_s1.slot.version};
          base_s1   = slot_s1.gc ? '0 : wb_base[MM_DRAM_ADDR_W-1:FRAME_SHIFT];
          offset_s1 = frame_t'(slot_s1.slot.aux);
        end
      endcase
    end
  end

  // The source frame is added in this stage, so that a beat still answers three cycles after its
  // request
  logic           valid_s2;
  prog_beat_req_t request_s2;
  token_t         token_s2;
  frame_t         source_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      request_s2 <= request_s1;
      token_s2   <= token_s1;
      source_s2  <= base_s1 + offset_s1;
    end
  end

  // STAGE 2: BEAT OUT
  assign beat_valid = valid_s2;

  assign beat_data = '{
          prog: request_s2.prog,
          beat: request_s2.beat,
          slot: '{reserved: '0, source: source_s2, token: token_s2}
      };

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{unit_s1.page, wb_base[FRAME_SHIFT-1:0], cache_base[FRAME_SHIFT-1:0]};

endmodule
