// Block-table format: fresh or kept entries, then the factory bad-block table mapped to spares.
module mm_blk_format
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned FORMAT_ID = 16,
    parameter int unsigned TABLE_ID = 32,
    localparam int unsigned SB_INDEX_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [MM_DRAM_ADDR_W-1:0] blk_base,
    // The table is 4 KiB aligned, so its low address bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [MM_DRAM_ADDR_W-1:0] bad_table_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bad_count_t                      bad_table_count,
    input  logic                            csr_blk_format,
    input  logic                            keep,
    output logic                            remap_valid,
    input  logic                            remap_ready,
    output blk_remap_t                      remap,
    input  logic                            remap_idle,
    output logic                            factory_valid,
    output blk_spare_t                      factory,
    output logic                            keep_q,
    output logic                            pool_sweep_start,
    output logic                            retired_write,
    output logic       [    SB_INDEX_W-1:0] retired_write_sb,
    output logic                            retired_write_bit,
    input  logic                            init_done,
    input  logic                            all_quiet,
    input  logic                            all_swept,
    output logic                            busy,
    output logic                            sweep_start,
    output logic                            owns_write,
    output logic                            blk_csr_format_done,
    output logic                            ar_valid,
    input  logic                            ar_ready,
    output dram_a_t                         ar,
    input  logic                            r_valid,
    // Response codes are not checked, and the last flag follows from the burst length
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t                         r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            aw_valid,
    input  logic                            aw_ready,
    output dram_a_t                         aw,
    output logic                            w_valid,
    input  logic                            w_ready,
    output dram_w_t                         w,
    input  logic                            b_valid,
    input  logic       [ MM_DRAM_LID_W-1:0] b_id
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PLANES_TOTAL = DIES * PLANES;
  localparam int unsigned PLANE_INDEX_W = (PLANES_TOTAL > 1) ? $clog2(PLANES_TOTAL) : 1;
  localparam int unsigned ENTRIES = SUPERBLOCKS * DIES * PLANES;
  localparam int unsigned ENTRIES_PER_BEAT = MM_DRAM_DATA_W / 64;
  localparam int unsigned BEATS = ENTRIES / ENTRIES_PER_BEAT;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned LINE_BYTES_W = 5;
  localparam int unsigned ENTRY_BYTES_W = 3;
  localparam int unsigned ENTRY_INDEX_W = MM_SB_W + DIE_W + PLANE_W;
  localparam logic [2:0] STATE_REMAPPED = 3'd1;
  localparam logic [2:0] STATE_RETIRED = 3'd4;
  localparam int unsigned SPARE_LSB = MM_PBLOCK_W;
  localparam int unsigned STATE_LSB = 2 * MM_PBLOCK_W + MM_PAGE_W;
  localparam int unsigned SB_BEATS = PLANES_TOTAL / ENTRIES_PER_BEAT;  // lines per superblock

  // BAD-BLOCK TABLE
  localparam int unsigned TABLE_ENTRY_W = 32;
  localparam int unsigned TABLE_PER_BEAT = MM_DRAM_DATA_W / TABLE_ENTRY_W;
  localparam int unsigned TABLE_LANE_W = $clog2(TABLE_PER_BEAT);
  localparam int unsigned TABLE_BEAT_W = MM_BAD_TABLE_COUNT_W - TABLE_LANE_W + 1;
  localparam int unsigned BURST_BEATS = 2;
  localparam int unsigned BUFFER_BEATS = 8;  // covers the DRAM latency at the walk rate
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned REGION_BYTES_W = 12;

  typedef logic [PLANE_INDEX_W-1:0] plane_index_t;

  typedef enum logic [3:0] {
    FORMAT_IDLE,
    FORMAT_DRAIN,
    FORMAT_WAIT,
    FORMAT_PICK,
    FORMAT_RANK,
    FORMAT_SEND,
    FORMAT_FINISH,
    KEEP_PICK,
    KEEP_ENTRY,
    KEEP_COUNT,
    KEEP_BITMAP,
    KEEP_WRITE,
    KEEP_POOL,
    KEEP_POOL_WAIT
  } format_state_e;

  format_state_e format_state_q;

  // FRESH TABLE
  // The table is written in bursts, four entries a beat, after the subunits have gone quiet.
  // Their sweeps run at the same time.
  logic [23:0] format_writes_q;
  logic format_aw_fire;
  logic format_b;
  logic fill_start;
  logic fill_busy;
  logic fill_sending;
  logic [BEAT_W-1:0] fill_beat;
  logic fill_done;
  logic fill_aw_valid;
  dram_a_t fill_aw;
  logic fill_w_valid;
  logic fill_w_last;
  logic unused_fill_ready;
  dram_w_t format_write;
  logic spares_swept;

  assign sweep_start = format_state_q == FORMAT_DRAIN && all_quiet;
  assign fill_start = sweep_start && !keep_q;
  assign format_b = b_valid && b_id == MM_DRAM_LID_W'(FORMAT_ID) && !fill_busy;

  mm_burst_fill #(
      .MAX_BEATS(BEATS)
  ) u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(fill_start),
      .start_ready(unused_fill_ready),
      .start_base (blk_base),
      .start_beats(BEAT_COUNT_W'(BEATS)),
      .start_id   (MM_DRAM_LID_W'(FORMAT_ID)),
      .busy       (fill_busy),
      .sending    (fill_sending),
      .beat       (fill_beat),
      .done_valid (fill_done),
      .done_ready (format_state_q == FORMAT_WAIT && all_swept && spares_swept),
      .aw_valid   (fill_aw_valid),
      .aw_ready   (aw_ready),
      .aw         (fill_aw),
      .w_valid    (fill_w_valid),
      .w_ready    (w_ready),
      .w_last     (fill_w_last),
      .b_valid    (b_valid),
      .b_id       (b_id)
  );

  // Fresh entry: physical block = superblock, no spare, switch page 0, good, erase 0, valid 0
  always_comb begin
    logic [MM_PBLOCK_W-1:0] physical;
    physical = MM_PBLOCK_W'((32'(fill_beat) * ENTRIES_PER_BEAT) >> (DIE_W + PLANE_W));
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      format_write.data[e*64+:64] = {11'd0, 16'd0, 3'd0, 8'd0, MM_NO_SPARE, physical};
    end
    format_write.strb = '1;
    format_write.last = fill_w_last;
  end

  // TABLE READS
  // Two-beat bursts are issued while the beat buffer has room for them, so several reads are in
  // flight and the walk below rarely waits on DRAM. The region is 4 KiB aligned, so no burst
  // crosses a 4 KiB boundary. A keeping format first reads the old block table through the same
  // buffer.
  logic table_phase;
  logic keep_phase;
  logic keep_take;
  logic send_done;
  logic wait_done;
  logic keep_begin;
  logic table_begin;
  logic [MM_DRAM_ADDR_W-1:REGION_BYTES_W] read_page;
  bad_count_t table_count_q;
  logic [TABLE_BEAT_W-1:0] table_beats_q;
  logic [TABLE_BEAT_W-1:0] table_read_beat_q;
  logic [BUFFER_COUNT_W-1:0] table_reserved_q;
  logic [TABLE_BEAT_W-1:0] table_beats_left;
  logic [1:0] table_burst_beats;
  logic table_ar_fire;
  logic table_r_valid;
  logic table_buffer_valid;
  logic table_buffer_pop;
  logic [MM_DRAM_DATA_W-1:0] table_buffer_head;
  // verilator lint_off UNUSEDSIGNAL
  logic table_buffer_ready;
  logic [BUFFER_COUNT_W-1:0] table_buffer_count;
  logic table_buffer_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  assign table_phase = format_state_q == FORMAT_PICK || format_state_q == FORMAT_RANK ||
      format_state_q == FORMAT_SEND;
  assign keep_phase = format_state_q >= KEEP_PICK && format_state_q <= KEEP_WRITE;
  assign wait_done = format_state_q == FORMAT_WAIT && (fill_done || keep_q) && all_swept &&
      spares_swept;
  assign keep_begin = wait_done && keep_q;
  assign table_begin = (wait_done && !keep_q) || (format_state_q == KEEP_POOL_WAIT && all_swept);
  assign read_page = keep_phase ? blk_base[MM_DRAM_ADDR_W-1:REGION_BYTES_W] :
      bad_table_base[MM_DRAM_ADDR_W-1:REGION_BYTES_W];
  assign table_beats_left = table_beats_q - table_read_beat_q;
  assign table_burst_beats = (table_beats_left >= TABLE_BEAT_W'(BURST_BEATS)) ? 2'(BURST_BEATS) :
      2'(table_beats_left);
  assign ar_valid = (table_phase || keep_phase) && table_beats_left != '0 &&
      32'(table_reserved_q) + BURST_BEATS <= BUFFER_BEATS;
  assign table_ar_fire = ar_valid && ar_ready;
  assign table_r_valid = r_valid && r.id == MM_DRAM_LID_W'(TABLE_ID);

  assign ar.id = MM_DRAM_LID_W'(TABLE_ID);
  assign ar.addr = {read_page, REGION_BYTES_W'(0)} +
      (MM_DRAM_ADDR_W'(table_read_beat_q) << LINE_BYTES_W);
  assign ar.len = 8'(table_burst_beats - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_count_q <= '0;
      table_beats_q <= '0;
      table_read_beat_q <= '0;
      table_reserved_q <= '0;
    end else begin
      if (sweep_start) begin
        table_count_q <= bad_table_count;
      end
      if (keep_begin) begin
        table_beats_q <= TABLE_BEAT_W'(BEATS);
        table_read_beat_q <= '0;
      end else if (table_begin) begin
        table_beats_q <= TABLE_BEAT_W'((32'(table_count_q) + TABLE_PER_BEAT - 1) >> TABLE_LANE_W);
        table_read_beat_q <= '0;
      end else if (table_ar_fire) begin
        table_read_beat_q <= table_read_beat_q + TABLE_BEAT_W'(table_burst_beats);
      end
      if (table_ar_fire || table_buffer_pop) begin
        table_reserved_q <= table_reserved_q +
            (table_ar_fire ? BUFFER_COUNT_W'(table_burst_beats) : '0) -
            BUFFER_COUNT_W'(table_buffer_pop);
      end
    end
  end

  // Space for every beat was reserved when its burst was issued
  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_table_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (table_r_valid),
      .in_ready   (table_buffer_ready),
      .in_data    (r.data),
      .out_valid  (table_buffer_valid),
      .out_ready  (table_buffer_pop),
      .out_data   (table_buffer_head),
      .count      (table_buffer_count),
      .almost_full(table_buffer_almost_full)
  );

  // TABLE WALK
  bad_count_t walk_index_q;
  logic [TABLE_LANE_W-1:0] walk_lane;
  logic walk_take;
  logic walk_end;
  blk_remap_t walk_entry;
  blk_remap_t entry_q;
  logic entry_in_range_q;
  logic [ENTRY_INDEX_W-1:0] entry_index_q;
  pblock_t spare_q;

  assign walk_lane = walk_index_q[TABLE_LANE_W-1:0];
  assign walk_end = walk_index_q == table_count_q;
  assign walk_take = format_state_q == FORMAT_PICK && !walk_end && table_buffer_valid;
  assign walk_entry = blk_remap_t'(table_buffer_head[32'(walk_lane)*TABLE_ENTRY_W+:$bits(
      blk_remap_t
  )]);
  assign table_buffer_pop = (walk_take &&
      (walk_lane == TABLE_LANE_W'(TABLE_PER_BEAT - 1) || walk_index_q + 1'b1 == table_count_q)) ||
      keep_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index_q <= '0;
    end else if (table_begin) begin
      walk_index_q <= '0;
    end else if (walk_take) begin
      walk_index_q <= walk_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take) begin
      entry_q <= walk_entry;
      entry_in_range_q <= 32'(walk_entry.sb) < SUPERBLOCKS && 32'(walk_entry.die) < DIES &&
          32'(walk_entry.plane) < PLANES;
      entry_index_q <= ENTRY_INDEX_W'(((32'(walk_entry.sb) << DIE_W | 32'(walk_entry.die)) <<
          PLANE_W) | 32'(walk_entry.plane));
    end
  end

  // KEEP WALK
  // Each line of the old table is taken from the buffer, its entries are rewritten, and every kept
  // spare is counted and sets its bitmap bit, one entry in three cycles as for the factory walk.
  // A remapped entry keeps its spare from page 0 and the retired state is kept, so the pool sweep
  // can pass over a retired superblock. Every count starts again from 0.
  logic keep_last_beat;
  logic keep_line_retired;
  logic keep_sb_end;
  logic [ENTRIES_PER_BEAT-1:0] keep_kept;
  logic [MM_DRAM_DATA_W-1:0] keep_line;
  logic [BEAT_W-1:0] keep_beat_q;
  logic [ENTRIES_PER_BEAT-1:0] keep_left_q;
  logic [MM_DRAM_DATA_W-1:0] keep_line_q;
  logic keep_retired_q;
  logic [1:0] keep_lane;
  logic [ENTRY_INDEX_W-1:0] keep_index;
  pblock_t keep_spare;
  pblock_t keep_used;
  blk_remap_t keep_block;

  assign keep_take = format_state_q == KEEP_PICK && table_buffer_valid;
  assign keep_last_beat = keep_beat_q == BEAT_W'(BEATS - 1);
  assign keep_sb_end = (32'(keep_beat_q) & (SB_BEATS - 1)) == SB_BEATS - 1;

  always_comb begin
    logic [MM_PBLOCK_W-1:0] physical;
    logic [2:0] old_state;
    pblock_t old_spare;
    physical = MM_PBLOCK_W'((32'(keep_beat_q) * ENTRIES_PER_BEAT) >> (DIE_W + PLANE_W));
    keep_line_retired = 1'b0;
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      old_state = table_buffer_head[e*64+STATE_LSB+:3];
      old_spare = table_buffer_head[e*64+SPARE_LSB+:MM_PBLOCK_W];
      keep_kept[e] = (old_state & STATE_REMAPPED) != '0 && 32'(old_spare) >= SUPERBLOCKS &&
          old_spare != MM_NO_SPARE;
      keep_line_retired = keep_line_retired || (old_state & STATE_RETIRED) != '0;
      keep_line[e*64+:64] = {
        11'd0,
        16'd0,
        (old_state & STATE_RETIRED) | (keep_kept[e] ? STATE_REMAPPED : 3'd0),
        8'd0,
        keep_kept[e] ? old_spare : MM_NO_SPARE,
        physical
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_beat_q <= '0;
      keep_left_q <= '0;
      keep_retired_q <= 1'b0;
    end else begin
      if (keep_begin) begin
        keep_beat_q <= '0;
        keep_retired_q <= 1'b0;
      end else if (format_state_q == KEEP_WRITE && send_done) begin
        keep_beat_q <= keep_beat_q + 1'b1;
      end
      if (keep_take) begin
        keep_left_q <= keep_kept;
        keep_retired_q <= keep_sb_end ? 1'b0 : keep_retired_q || keep_line_retired;
      end else if (format_state_q == KEEP_BITMAP && remap_ready) begin
        keep_left_q[keep_lane] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keep_take) begin
      keep_line_q <= keep_line;
    end
  end

  // The bit of a superblock is written with its last line
  assign retired_write = keep_take && keep_sb_end;
  assign retired_write_sb = SB_INDEX_W'((32'(keep_beat_q) * ENTRIES_PER_BEAT) >> (DIE_W + PLANE_W));
  assign retired_write_bit = keep_retired_q || keep_line_retired;

  always_comb begin
    keep_lane = '0;
    for (int e = ENTRIES_PER_BEAT - 1; e >= 0; e--) begin
      if (keep_left_q[e]) begin
        keep_lane = 2'(e);
      end
    end
  end

  assign keep_index = ENTRY_INDEX_W'(32'(keep_beat_q) * ENTRIES_PER_BEAT + 32'(keep_lane));
  assign keep_spare = keep_line_q[32'(keep_lane)*64+SPARE_LSB+:MM_PBLOCK_W];
  assign keep_used = keep_spare - pblock_t'(SUPERBLOCKS) + 1'b1;
  assign keep_block = '{
          sb: sb_t'(32'(keep_index) >> (DIE_W + PLANE_W)),
          die: die_t'((32'(keep_index) >> PLANE_W) & (DIES - 1)),
          plane: MM_PLANE_W'(32'(keep_index) & (PLANES - 1))
      };

  // SPARES USED PER PLANE
  // The k-th in-range entry of a plane takes spare SUPERBLOCKS + k. A plane whose next spare
  // number would be 0x1FFF has none left, and its later entries are not mapped.
  logic spare_sweeping_q;
  plane_index_t spare_sweep_index_q;
  logic spare_en;
  logic spare_we;
  plane_index_t spare_addr;
  pblock_t spare_wr_data;
  pblock_t spare_count;
  pblock_t spare_next;
  logic spare_mapped;

  assign spares_swept = !spare_sweeping_q;
  assign spare_next   = pblock_t'(SUPERBLOCKS) + spare_count;
  assign spare_mapped = entry_in_range_q && spare_count != MM_NO_SPARE - pblock_t'(SUPERBLOCKS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_sweeping_q <= 1'b0;
      spare_sweep_index_q <= '0;
    end else if (sweep_start) begin
      spare_sweeping_q <= 1'b1;
      spare_sweep_index_q <= '0;
    end else if (spare_sweeping_q) begin
      spare_sweep_index_q <= spare_sweep_index_q + 1'b1;
      if (spare_sweep_index_q == plane_index_t'(PLANES_TOTAL - 1)) begin
        spare_sweeping_q <= 1'b0;
      end
    end
  end

  always_comb begin
    spare_en = 1'b0;
    spare_we = 1'b0;
    spare_addr = plane_index_t'(32'(walk_entry.die) * PLANES + 32'(walk_entry.plane));
    spare_wr_data = '0;
    if (spare_sweeping_q) begin
      spare_en   = 1'b1;
      spare_we   = 1'b1;
      spare_addr = spare_sweep_index_q;
    end else if (format_state_q == FORMAT_RANK) begin
      // The count is written back in every case, unchanged for an entry that is passed over, so
      // that the RAM enable does not wait for the compare
      spare_en = 1'b1;
      spare_we = 1'b1;
      spare_addr = plane_index_t'(32'(entry_q.die) * PLANES + 32'(entry_q.plane));
      spare_wr_data = spare_count + pblock_t'(spare_mapped);
    end else if (walk_take) begin
      spare_en = 1'b1;
    end else if (format_state_q == KEEP_ENTRY) begin
      spare_en   = 1'b1;
      spare_addr = plane_index_t'(keep_index);
    end else if (format_state_q == KEEP_COUNT) begin
      spare_en = 1'b1;
      spare_we = 1'b1;
      spare_addr = plane_index_t'(keep_index);
      spare_wr_data = (keep_used > spare_count) ? keep_used : spare_count;
    end
  end

  mm_ram_1p #(
      .DEPTH(PLANES_TOTAL),
      .WIDTH(MM_PBLOCK_W)
  ) u_spare_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (spare_en),
      .we     (spare_we),
      .addr   (spare_addr),
      .wr_data(spare_wr_data),
      .rd_data(spare_count)
  );

  always_ff @(posedge clk) begin
    if (format_state_q == FORMAT_RANK) begin
      spare_q <= spare_next;
    end
  end

  // REMAPPED ENTRY
  // The superblock stays the physical block, and the spare serves the block from page 0
  logic remap_sent_q;
  logic aw_sent_q;
  logic w_sent_q;
  logic send_aw;
  logic send_w;
  dram_a_t bad_address;
  dram_w_t bad_write;
  logic [1:0] bad_lane;

  logic send_phase;
  logic remap_phase;

  // A kept line goes out as a single beat over the same address and data handshakes, with no
  // bitmap set of its own
  assign send_phase = format_state_q == FORMAT_SEND || format_state_q == KEEP_WRITE;
  assign remap_phase = format_state_q == FORMAT_SEND || format_state_q == KEEP_BITMAP;
  assign send_aw = send_phase && !aw_sent_q;
  assign send_w = send_phase && !w_sent_q;
  assign remap_valid = remap_phase && !remap_sent_q && remap_ready;
  assign remap = (format_state_q == KEEP_BITMAP) ? keep_block : entry_q;
  assign send_done = (remap_sent_q || remap_ready || format_state_q == KEEP_WRITE) &&
      (aw_sent_q || aw_ready) && (w_sent_q || w_ready);
  assign format_aw_fire = send_aw && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_sent_q <= 1'b0;
      aw_sent_q <= 1'b0;
      w_sent_q <= 1'b0;
    end else if (format_state_q == KEEP_BITMAP) begin
      remap_sent_q <= 1'b0;
    end else if (!send_phase || send_done) begin
      remap_sent_q <= 1'b0;
      aw_sent_q <= 1'b0;
      w_sent_q <= 1'b0;
    end else begin
      remap_sent_q <= remap_sent_q || remap_ready;
      aw_sent_q <= aw_sent_q || aw_ready;
      w_sent_q <= w_sent_q || w_ready;
    end
  end

  assign bad_lane = entry_index_q[1:0];
  assign bad_address.id = MM_DRAM_LID_W'(FORMAT_ID);
  assign bad_address.addr = (format_state_q == KEEP_WRITE) ?
      blk_base + (MM_DRAM_ADDR_W'(keep_beat_q) << LINE_BYTES_W) :
      blk_base + (((MM_DRAM_ADDR_W'(entry_index_q) << ENTRY_BYTES_W) >> LINE_BYTES_W) <<
      LINE_BYTES_W);
  assign bad_address.len = '0;

  always_comb begin
    bad_write.data = '0;
    bad_write.data[32'(bad_lane)*64+:64] = {
      11'd0, 16'd0, STATE_REMAPPED, 8'd0, spare_q, pblock_t'(entry_q.sb)
    };
    bad_write.strb = MM_DRAM_STRB_W'(8'hFF) << (32'(bad_lane) * 8);
    bad_write.last = 1'b1;
    if (format_state_q == KEEP_WRITE) begin
      bad_write.data = keep_line_q;
      bad_write.strb = '1;
    end
  end

  // Each block mapped onto a spare is counted by mm_fail, so run-time spares follow on. Entries
  // are at least three cycles apart, which its two-entry queue needs.
  assign factory_valid = (format_state_q == FORMAT_RANK && spare_mapped) ||
      format_state_q == KEEP_COUNT;
  assign factory = (format_state_q == KEEP_COUNT) ?
      '{die: keep_block.die, plane: keep_block.plane, spare: keep_spare} :
      '{die: entry_q.die, plane: entry_q.plane, spare: spare_next};

  // Writes of one id complete in order, so a block listed twice ends on its later spare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_writes_q <= '0;
    end else if (format_aw_fire != format_b) begin
      format_writes_q <= format_aw_fire ? format_writes_q + 1'b1 : format_writes_q - 1'b1;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_state_q <= FORMAT_IDLE;
    end else begin
      unique case (format_state_q)
        FORMAT_IDLE: begin
          if (csr_blk_format && init_done) begin
            format_state_q <= FORMAT_DRAIN;
          end
        end
        FORMAT_DRAIN: begin
          if (all_quiet) begin
            format_state_q <= FORMAT_WAIT;
          end
        end
        FORMAT_WAIT: begin
          if (keep_begin) begin
            format_state_q <= KEEP_PICK;
          end else if (wait_done) begin
            format_state_q <= FORMAT_PICK;
          end
        end
        FORMAT_PICK: begin
          if (walk_end) begin
            format_state_q <= FORMAT_FINISH;
          end else if (walk_take) begin
            format_state_q <= FORMAT_RANK;
          end
        end
        FORMAT_RANK: begin
          if (spare_mapped) begin
            format_state_q <= FORMAT_SEND;
          end else begin
            format_state_q <= FORMAT_PICK;
          end
        end
        FORMAT_SEND: begin
          if (send_done) begin
            format_state_q <= FORMAT_PICK;
          end
        end
        FORMAT_FINISH: begin
          if (format_writes_q == '0 && remap_idle) begin
            format_state_q <= FORMAT_IDLE;
          end
        end
        KEEP_PICK: begin
          if (keep_take) begin
            format_state_q <= (keep_kept != '0) ? KEEP_ENTRY : KEEP_WRITE;
          end
        end
        KEEP_ENTRY: format_state_q <= KEEP_COUNT;
        KEEP_COUNT: format_state_q <= KEEP_BITMAP;
        KEEP_BITMAP: begin
          if (remap_ready) begin
            format_state_q <= (keep_left_q != ENTRIES_PER_BEAT'(1) << keep_lane) ? KEEP_ENTRY :
                KEEP_WRITE;
          end
        end
        KEEP_WRITE: begin
          if (send_done) begin
            format_state_q <= keep_last_beat ? KEEP_POOL : KEEP_PICK;
          end
        end
        // The pool is swept only now, so that it can pass over the retired superblocks
        KEEP_POOL: format_state_q <= KEEP_POOL_WAIT;
        KEEP_POOL_WAIT: begin
          if (all_swept) begin
            format_state_q <= FORMAT_PICK;
          end
        end
        default: format_state_q <= FORMAT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_csr_format_done <= 1'b0;
    end else begin
      blk_csr_format_done <= format_state_q == FORMAT_FINISH && format_writes_q == '0 && remap_idle;
    end
  end

  // DRAM WRITES
  assign busy = format_state_q != FORMAT_IDLE;
  assign owns_write = fill_sending || send_phase;
  assign aw_valid = fill_aw_valid || send_aw;
  assign aw = send_phase ? bad_address : fill_aw;
  assign w_valid = fill_w_valid || send_w;
  assign w = send_phase ? bad_write : format_write;

  // KEEP SETTING
  // Taken when the format starts, and held for the pool sweep that follows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= 1'b0;
    end else if (format_state_q == FORMAT_IDLE && csr_blk_format && init_done) begin
      keep_q <= keep;
    end
  end

  assign pool_sweep_start = keep_q ? format_state_q == KEEP_POOL : sweep_start;

endmodule
