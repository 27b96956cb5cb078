// Descriptor build and issue of dequeued flash operations onto the flash work stream.
module mm_sched_issue
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned CONTEXTS = 1024,
    parameter int unsigned READ_SLOTS = 16,
    parameter int unsigned PROGRAM_SLOTS = 2,
    localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Dequeued operations
    input logic                         build_valid,
    input logic         [CONTEXT_W-1:0] build_context,
    input sched_build_t                 build_op,
    input logic                         table_lookup,

    // Physical blocks
    output logic        sched_blk_pblock_req_valid,
    input  logic        sched_blk_pblock_req_ready,
    output pblock_req_t sched_blk_pblock_req,
    input  logic        blk_sched_pblock_rsp_valid,
    input  pblock_rsp_t blk_sched_pblock_rsp,

    // Program slot beats
    output logic           sched_alloc_beat_req_valid,
    input  logic           sched_alloc_beat_req_ready,
    output prog_beat_req_t sched_alloc_beat_req,
    input  logic           alloc_sched_beat_valid,
    input  prog_beat_t     alloc_sched_beat,

    // Flash work stream
    output logic                    m_fw_tvalid,
    input  logic                    m_fw_tready,
    output logic [           127:0] m_fw_tdata,
    output logic                    m_fw_tlast,
    output logic [MM_CHANNEL_W-1:0] m_fw_tdest,

    // Issue events
    output logic   read_issued,
    output logic   flash_read_issued,
    output logic   program_issued,
    output logic   program_built,
    output die_t   program_built_die,
    output logic   header_issued,
    output op_id_t header_op_id
);

  localparam int unsigned CHANNEL_W = mm_log2(CHANNELS);
  localparam int unsigned BEATS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned BEAT_COUNT_W = MM_BEAT_W + 1;
  localparam int unsigned BEAT_INDEX_W = $clog2(BEATS);
  localparam int unsigned PROGRAM_SLOT_W = (PROGRAM_SLOTS > 1) ? $clog2(PROGRAM_SLOTS) : 1;
  localparam int unsigned PENDING_W = $clog2(PROGRAM_SLOTS + 1);
  localparam int unsigned BLOCK_FIFO_DEPTH = READ_SLOTS + PROGRAM_SLOTS;
  localparam int unsigned STREAM_W = 1 + 128 + MM_CHANNEL_W;
  localparam logic [BEAT_COUNT_W-1:0] LAST_BEAT = BEAT_COUNT_W'(BEATS);
  localparam logic [PROGRAM_SLOT_W-1:0] LAST_PROGRAM_SLOT = PROGRAM_SLOT_W'(PROGRAM_SLOTS - 1);

  // BUILD TABLE
  // The block request leaves a cycle after the table write, so a response always finds its entry.
  logic         build_rd_en;
  sched_build_t build_rd_data;
  pblock_req_t  block_req;

  mm_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(sched_build_t))
  ) u_build_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (build_rd_en),
      .rd_addr(blk_sched_pblock_rsp.tag[CONTEXT_W-1:0]),
      .rd_data(build_rd_data),
      .wr_en  (build_valid),
      .wr_addr(build_context),
      .wr_data(build_op)
  );

  // BLOCK REQUESTS
  // Sized for every operation holding a read or program slot, so a push always finds room.
  assign block_req.tag = op_id_t'(build_context);
  assign block_req.sb = build_op.entry.sb;
  assign block_req.die = build_op.die;
  // An erase asks with the last page, so a block that has a spare erases the spare, which serves
  // the whole block after the erase.
  assign block_req.page = (build_op.entry.op_class == SCHED_ERASE) ? '1 : build_op.entry.page;
  assign block_req.planes = (build_op.entry.op_class inside {SCHED_MAP_READ, SCHED_HOST_READ,
      SCHED_GC_READ}) ? 4'(1) << build_op.entry.plane : build_op.entry.plane_mask;
  assign block_req.from_table = table_lookup;

  // verilator lint_off UNUSEDSIGNAL
  logic block_fifo_in_ready;  // watched by the bound checker
  logic [$clog2(BLOCK_FIFO_DEPTH+1)-1:0] block_fifo_count;
  logic block_fifo_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  mm_fifo #(
      .WIDTH($bits(pblock_req_t)),
      .DEPTH(BLOCK_FIFO_DEPTH)
  ) u_block_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (build_valid),
      .in_ready   (block_fifo_in_ready),
      .in_data    (block_req),
      .out_valid  (sched_blk_pblock_req_valid),
      .out_ready  (sched_blk_pblock_req_ready),
      .out_data   (sched_blk_pblock_req),
      .count      (block_fifo_count),
      .almost_full(block_fifo_almost_full)
  );

  // RESPONSE STAGE
  logic        built_valid_q;
  pblock_rsp_t built_rsp_q;
  fw_hdr_t     built_header;
  logic        built_read;
  logic        built_erase;
  logic        built_program;

  assign build_rd_en = blk_sched_pblock_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      built_valid_q <= 1'b0;
    end else begin
      built_valid_q <= blk_sched_pblock_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_sched_pblock_rsp_valid) begin
      built_rsp_q <= blk_sched_pblock_rsp;
    end
  end

  always_comb begin
    built_header       = '0;
    built_header.op_id = built_rsp_q.tag;
    built_header.die   = build_rd_data.die;
    built_header.page  = build_rd_data.entry.page;
    built_header.block = built_rsp_q.block;
    if (build_rd_data.entry.op_class inside {SCHED_MAP_READ, SCHED_HOST_READ, SCHED_GC_READ}) begin
      built_header.op         = FW_READ;
      built_header.plane      = build_rd_data.entry.plane;
      built_header.slot       = build_rd_data.entry.slot;
      built_header.whole_page = build_rd_data.entry.whole_page;
      built_header.dest       = build_rd_data.entry.dest;
    end else if (build_rd_data.entry.op_class == SCHED_ERASE) begin
      built_header.op         = FW_ERASE;
      built_header.plane_mask = build_rd_data.entry.plane_mask;
    end else begin
      built_header.op         = FW_PROGRAM;
      built_header.plane_mask = build_rd_data.entry.plane_mask;
    end

    // Planes outside the operation
    for (int plane = 0; plane < 4; plane++) begin
      if (built_header.op == FW_READ ? 32'(built_header.plane) != plane :
          !built_header.plane_mask[plane]) begin
        built_header.block[plane] = '0;
      end
    end
  end

  assign built_read    = built_valid_q && (built_header.op == FW_READ);
  assign built_erase   = built_valid_q && (built_header.op == FW_ERASE);
  assign built_program = built_valid_q && (built_header.op == FW_PROGRAM);

  // READY READS AND ERASES
  logic read_fifo_valid;
  logic read_fifo_pop;
  fw_hdr_t read_fifo_header;
  // verilator lint_off UNUSEDSIGNAL
  logic read_fifo_in_ready;  // watched by the bound checker
  logic [$clog2(READ_SLOTS+1)-1:0] read_fifo_count;
  logic read_fifo_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  mm_fifo #(
      .WIDTH($bits(fw_hdr_t)),
      .DEPTH(READ_SLOTS)
  ) u_read_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (built_read || built_erase),
      .in_ready   (read_fifo_in_ready),
      .in_data    (built_header),
      .out_valid  (read_fifo_valid),
      .out_ready  (read_fifo_pop),
      .out_data   (read_fifo_header),
      .count      (read_fifo_count),
      .almost_full(read_fifo_almost_full)
  );

  // PROGRAM SLOTS
  logic [PROGRAM_SLOTS-1:0] program_valid_q;
  fw_hdr_t program_header_q[PROGRAM_SLOTS];
  prog_id_t program_id_q[PROGRAM_SLOTS];
  logic [BEAT_COUNT_W-1:0] program_beats_q[PROGRAM_SLOTS];
  fw_slot_t program_beat_q[PROGRAM_SLOTS][BEATS];
  logic [PROGRAM_SLOT_W-1:0] program_write_q;
  logic [PROGRAM_SLOT_W-1:0] program_read_q;
  logic program_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_write_q <= '0;
    end else if (built_program) begin
      program_write_q <= (program_write_q == LAST_PROGRAM_SLOT) ? '0 :
          program_write_q + PROGRAM_SLOT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_read_q <= '0;
    end else if (program_release) begin
      program_read_q <= (program_read_q == LAST_PROGRAM_SLOT) ? '0 :
          program_read_q + PROGRAM_SLOT_W'(1);
    end
  end

  // BEAT FETCH
  // Slots are fetched in the order they were filled, one beat request per cycle.
  logic [PROGRAM_SLOT_W-1:0] fetch_slot_q;
  logic [MM_BEAT_W-1:0] fetch_beat_q;
  logic [PENDING_W-1:0] fetch_pending_q;
  logic fetch_fire;
  logic fetch_last;

  assign sched_alloc_beat_req_valid = fetch_pending_q != '0;
  assign sched_alloc_beat_req.prog = program_id_q[fetch_slot_q];
  assign sched_alloc_beat_req.beat = fetch_beat_q;
  assign fetch_fire = sched_alloc_beat_req_valid && sched_alloc_beat_req_ready;
  assign fetch_last = fetch_beat_q == MM_BEAT_W'(BEATS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_slot_q    <= '0;
      fetch_beat_q    <= '0;
      fetch_pending_q <= '0;
    end else begin
      if (fetch_fire) begin
        fetch_beat_q <= fetch_last ? '0 : fetch_beat_q + MM_BEAT_W'(1);
      end
      if (fetch_fire && fetch_last) begin
        fetch_slot_q <= (fetch_slot_q == LAST_PROGRAM_SLOT) ? '0 :
            fetch_slot_q + PROGRAM_SLOT_W'(1);
      end
      if (built_program != (fetch_fire && fetch_last)) begin
        fetch_pending_q <= built_program ? fetch_pending_q + PENDING_W'(1) :
            fetch_pending_q - PENDING_W'(1);
      end
    end
  end

  // BEAT RETURN
  logic [PROGRAM_SLOTS-1:0] beat_match;
  // verilator lint_off UNUSEDSIGNAL
  logic beat_overflow;  // watched by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    beat_overflow = 1'b0;
    for (int slot = 0; slot < PROGRAM_SLOTS; slot++) begin
      beat_match[slot] = alloc_sched_beat_valid && program_valid_q[slot] &&
          (program_id_q[slot] == alloc_sched_beat.prog);
      beat_overflow = beat_overflow || (beat_match[slot] && (program_beats_q[slot] == LAST_BEAT));
    end
  end

  for (genvar slot = 0; slot < PROGRAM_SLOTS; slot++) begin : g_program_slot
    logic slot_fill;
    logic slot_release;

    assign slot_fill    = built_program && (program_write_q == PROGRAM_SLOT_W'(slot));
    assign slot_release = program_release && (program_read_q == PROGRAM_SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        program_valid_q[slot] <= 1'b0;
        program_beats_q[slot] <= '0;
      end else begin
        if (slot_fill) begin
          program_valid_q[slot] <= 1'b1;
        end else if (slot_release) begin
          program_valid_q[slot] <= 1'b0;
        end
        if (slot_fill) begin
          program_beats_q[slot] <= '0;
        end else if (beat_match[slot]) begin
          program_beats_q[slot] <= program_beats_q[slot] + BEAT_COUNT_W'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (slot_fill) begin
        program_header_q[slot] <= built_header;
        program_id_q[slot]     <= build_rd_data.entry.ctx[MM_PROG_W-1:0];
      end
    end

    for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
      always_ff @(posedge clk) begin
        if (beat_match[slot] && (alloc_sched_beat.beat == MM_BEAT_W'(beat))) begin
          program_beat_q[slot][beat] <= alloc_sched_beat.slot;
        end
      end
    end
  end

  // STREAM OUTPUT
  // A program holds the stream from its header to its last slot beat, so its beats stay
  // contiguous. Reads and ready programs take turns when both wait.
  logic stream_active_q;
  logic [BEAT_COUNT_W-1:0] stream_beat_q;
  logic prefer_program_q;
  logic program_ready;
  logic choose_program;
  logic stream_valid;
  logic stream_ready;
  logic stream_fire;
  logic [127:0] stream_data;
  logic stream_last;
  logic [CHANNEL_W-1:0] stream_channel;
  logic [MM_CHANNEL_W-1:0] stream_dest;
  fw_hdr_t program_header;
  logic [BEAT_INDEX_W-1:0] stream_slot_beat;
  logic offer_wait_q;  // a header is offered and not yet taken
  logic offer_program_q;  // that header is a program's

  assign stream_slot_beat = BEAT_INDEX_W'(stream_beat_q - BEAT_COUNT_W'(1));

  assign program_header = program_header_q[program_read_q];
  assign program_ready = program_valid_q[program_read_q] &&
      (program_beats_q[program_read_q] == LAST_BEAT);
  // A header offered to the skid stays offered until taken, because the skid expects its input to
  // hold, so the read-or-program choice is frozen while the port waits.
  assign choose_program = offer_wait_q ? offer_program_q :
      program_ready && (!read_fifo_valid || prefer_program_q);

  always_comb begin
    stream_valid = 1'b0;
    stream_data = '0;
    stream_last = 1'b0;
    stream_channel = '0;
    if (stream_active_q) begin
      stream_valid = 1'b1;
      stream_data = program_beat_q[program_read_q][stream_slot_beat];
      stream_last = stream_beat_q == LAST_BEAT;
      stream_channel = program_header.die[CHANNEL_W-1:0];
    end else if (choose_program) begin
      stream_valid = 1'b1;
      stream_data = program_header;
      stream_channel = program_header.die[CHANNEL_W-1:0];
    end else if (read_fifo_valid) begin
      stream_valid = 1'b1;
      stream_data = read_fifo_header;
      stream_last = 1'b1;
      stream_channel = read_fifo_header.die[CHANNEL_W-1:0];
    end
  end

  assign stream_dest = MM_CHANNEL_W'(stream_channel);
  assign stream_fire = stream_valid && stream_ready;
  assign read_fifo_pop = stream_fire && !stream_active_q && !choose_program;
  assign program_release = stream_fire && stream_active_q && stream_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q  <= 1'b0;
      stream_beat_q    <= '0;
      prefer_program_q <= 1'b0;
    end else if (stream_fire) begin
      if (!stream_active_q) begin
        stream_active_q  <= choose_program;
        stream_beat_q    <= BEAT_COUNT_W'(1);
        prefer_program_q <= !choose_program;
      end else begin
        stream_active_q <= !stream_last;
        stream_beat_q   <= stream_beat_q + BEAT_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait_q    <= 1'b0;
      offer_program_q <= 1'b0;
    end else begin
      offer_wait_q    <= stream_valid && !stream_ready && !stream_active_q;
      offer_program_q <= choose_program;
    end
  end

  mm_skid #(
      .WIDTH(STREAM_W)
  ) u_stream_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_valid),
      .in_ready (stream_ready),
      .in_data  ({stream_last, stream_data, stream_dest}),
      .out_valid(m_fw_tvalid),
      .out_ready(m_fw_tready),
      .out_data ({m_fw_tlast, m_fw_tdata, m_fw_tdest})
  );

  // ISSUE EVENTS
  assign read_issued    = read_fifo_pop;
  assign flash_read_issued = read_fifo_pop && (read_fifo_header.op == FW_READ);
  assign program_issued = program_release;
  assign program_built  = built_program;
  assign program_built_die = build_rd_data.die;
  assign header_issued  = stream_fire && !stream_active_q;
  assign header_op_id   = choose_program ? program_header.op_id : read_fifo_header.op_id;

endmodule
