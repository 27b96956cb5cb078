// Erase step: count reset, block-table rewrite of the erased superblock, and return to the pool.
module mm_blk_erase
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned ID_BASE = 24,
    parameter int unsigned LINE_READS = 4,  // reads shared with the delta lines
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned OP_COUNT_W = 4,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic          [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                               hold,
    input  logic                               swept,
    input  logic                               sweep_start,
    output logic                               quiet,
    input  logic                               gc_blk_erased_valid,
    output logic                               gc_blk_erased_ready,
    // The fail flag is acted on through mm_fail, which sends the remaps and retire marks
    /* verilator lint_off UNUSEDSIGNAL */
    input  gc_erased_t                         gc_blk_erased,
    /* verilator lint_on UNUSEDSIGNAL */
    // Remaps and retires of mm_fail
    input  logic                               fail_busy,
    input  logic                               fail_remap_valid,
    output logic                               fail_remap_ready,
    input  fail_remap_t                        fail_remap,
    output logic                               remap_entry_valid,
    input  logic                               remap_write,
    output logic                               remap_done_valid,
    output remap_result_e                      remap_done,
    output blk_map_t                           remap_entry,
    output logic                               bitmap_valid,
    input  logic                               bitmap_ready,
    output blk_remap_t                         bitmap,
    input  logic                               retire_valid,
    // Superblock numbers are below SUPERBLOCKS, so the upper bits are zero at reduced geometries
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_t                                retire_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               retired_valid,
    output sb_t                                retired_sb,
    input  logic                               retired_ack,
    // Summary marks of mm_fail, read at a victim pick
    input  logic                               summary_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_t                                summary_sb,
    input  sb_t                                summary_read_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               summary_read,
    output logic                               summary_bit,
    // Count pipeline
    output logic                               erase_valid,
    input  logic                               erase_ready,
    output logic          [          SB_W-1:0] erase_sb,
    input  logic                               erase_done,
    input  logic          [    MM_ERASE_W-1:0] erase_count,
    // Order against the delta lines
    input  logic          [    OP_COUNT_W-1:0] op_queued,
    input  logic                               op_pop,
    output logic                               guard_valid,
    output logic          [          SB_W-1:0] guard_sb,
    input  logic                               guard_lines_busy,
    output logic                               table_active,
    input  logic          [               3:0] delta_reads,
    // Return to the pool
    output logic                               release_valid,
    input  logic                               release_ready,
    output logic          [          SB_W-1:0] release_sb,
    // DRAM
    output logic                               ar_valid,
    input  logic                               ar_ready,
    output dram_a_t                            ar,
    input  logic                               r_valid,
    // Every read is a single beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t                            r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               aw_valid,
    input  logic                               aw_ready,
    output dram_a_t                            aw,
    output logic                               w_valid,
    input  logic                               w_ready,
    output dram_w_t                            w,
    input  logic                               b_valid
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned ENTRIES_PER_LINE = MM_DRAM_DATA_W / 64;
  localparam int unsigned LINES = DIES * PLANES / ENTRIES_PER_LINE;  // block-table lines per superblock
  localparam int unsigned LINE_COUNT_W = $clog2(LINES + 1);
  localparam int unsigned LINE_BYTES_W = 5;
  localparam int unsigned READS = 2;
  localparam int unsigned ENTRY_INDEX_W = SB_W + mm_log2(CHANNELS * WAYS) + mm_log2(PLANES);
  localparam int unsigned ERASE_LSB = 37;
  localparam int unsigned VALID_LSB = 53;
  localparam int unsigned VALID_W = 11;
  localparam int unsigned SPARE_LSB = MM_PBLOCK_W;
  localparam int unsigned SWITCH_LSB = 2 * MM_PBLOCK_W;
  localparam int unsigned STATE_LSB = SWITCH_LSB + MM_PAGE_W;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned ENTRY_BYTES_W = 3;
  localparam logic [2:0] STATE_REMAPPED = 3'd1;
  localparam logic [2:0] STATE_RETIRED = 3'd4;

  typedef enum logic [3:0] {
    ERASE_IDLE,
    ERASE_COUNT,
    ERASE_DRAIN,
    ERASE_LINES,
    ERASE_TABLE,
    ERASE_RELEASE,
    REMAP_LINES,
    REMAP_READ,
    REMAP_DATA,
    REMAP_JOURNAL,
    REMAP_WRITE,
    REMAP_RESPONSE,
    REMAP_BITMAP,
    REMAP_DONE
  } erase_state_e;

  typedef struct packed {
    logic [MM_DRAM_ADDR_W-1:0] addr;
    logic [MM_DRAM_DATA_W-1:0] data;
  } line_write_t;

  erase_state_e state_q;
  logic [SB_W-1:0] sb_q;
  logic counted_q;
  logic [MM_ERASE_W-1:0] erase_count_q;
  logic [OP_COUNT_W-1:0] ops_left_q;

  // Open FIFO outputs and checker flags
  // verilator lint_off UNUSEDSIGNAL
  logic erased_out_of_range;
  logic write_fifo_ready;
  logic write_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  // RETIRE MARKS
  // One bit per superblock, set by mm_fail and read when the erased report is accepted.
  logic retire_sweeping_q;
  logic [SB_W-1:0] retire_sweep_q;
  logic retire_read;
  logic retire_bit;
  logic retire_write;
  logic [SB_W-1:0] retire_write_sb;
  logic retire_write_bit;
  logic retire_q;
  logic retire_found_q;
  logic retiring;
  logic retire_capture_q;
  logic retire_clear;
  logic retire_sent_q;
  logic retire_acked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_sweeping_q <= 1'b1;
      retire_sweep_q <= '0;
    end else if (sweep_start) begin
      retire_sweeping_q <= 1'b1;
      retire_sweep_q <= '0;
    end else if (retire_sweeping_q) begin
      retire_sweep_q <= retire_sweep_q + 1'b1;
      if (retire_sweep_q == SB_W'(SUPERBLOCKS - 1)) begin
        retire_sweeping_q <= 1'b0;
      end
    end
  end

  // A mark and a clear never meet in one cycle, because the clear waits for a cycle without a mark
  always_comb begin
    retire_write = 1'b1;
    retire_write_sb = retire_sweep_q;
    retire_write_bit = 1'b0;
    if (retire_valid) begin
      retire_write_sb  = SB_W'(retire_sb);
      retire_write_bit = 1'b1;
    end else if (!retire_sweeping_q) begin
      retire_write = retire_clear;
      retire_write_sb = sb_q;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(1)
  ) u_retire (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (retire_read),
      .rd_addr(SB_W'(gc_blk_erased.sb)),
      .rd_data(retire_bit),
      .wr_en  (retire_write),
      .wr_addr(retire_write_sb),
      .wr_data(retire_write_bit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_capture_q <= 1'b0;
      retire_q <= 1'b0;
    end else begin
      retire_capture_q <= retire_read;
      if (retire_capture_q) begin
        retire_q <= retire_bit;
      end
    end
  end

  // A retired superblock stays in the step until mm_fail has its JR_SB_RETIRE acknowledged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_sent_q  <= 1'b0;
      retire_acked_q <= 1'b0;
    end else if (state_q != ERASE_RELEASE) begin
      retire_sent_q  <= 1'b0;
      retire_acked_q <= 1'b0;
    end else begin
      retire_sent_q  <= retire_sent_q || retired_valid;
      retire_acked_q <= retire_acked_q || retired_ack;
    end
  end

  // A refused remap writes the retired state into its entry before the mark is set, so the entry
  // still retires the superblock when the mark was lost to a power cut
  assign retiring = retire_q || retire_found_q;
  assign retired_valid = state_q == ERASE_RELEASE && retiring && !retire_sent_q;
  assign retired_sb = sb_t'(sb_q);
  assign retire_clear = state_q == ERASE_RELEASE && retiring && retire_acked_q && !retire_valid;

  // SUMMARY MARKS
  // One bit per superblock, cleared while the erase step rewrites the table. The step lasts many
  // cycles, so the clear always finds one without a mark.
  logic summary_write;
  logic [SB_W-1:0] summary_write_sb;
  logic summary_write_bit;

  always_comb begin
    summary_write = 1'b1;
    summary_write_sb = retire_sweep_q;
    summary_write_bit = 1'b0;
    if (!retire_sweeping_q) begin
      summary_write = summary_valid || state_q == ERASE_TABLE;
      summary_write_sb = summary_valid ? SB_W'(summary_sb) : sb_q;
      summary_write_bit = summary_valid;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(1)
  ) u_summary (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (summary_read),
      .rd_addr(SB_W'(summary_read_sb)),
      .rd_data(summary_bit),
      .wr_en  (summary_write),
      .wr_addr(summary_write_sb),
      .wr_data(summary_write_bit)
  );

  // SEQUENCE
  logic table_done;
  logic remap_start;
  logic remap_read_sent;
  logic remap_line_here;
  logic remap_line_written;
  logic remap_needs_write;
  logic remap_mark_q;
  logic remap_active;
  fail_remap_t remap_q;
  logic [ENTRY_INDEX_W-1:0] remap_index;
  logic [1:0] remap_lane;
  logic [MM_DRAM_ADDR_W-1:0] remap_line_addr;
  logic remap_read_room;
  logic [MM_DRAM_DATA_W-1:0] remap_line_q;
  remap_result_e remap_result_q;
  logic remap_aw_sent_q;
  logic remap_w_sent_q;
  logic [63:0] old_entry;
  logic [63:0] new_entry;
  remap_result_e new_result;

  // The erased report waits while mm_fail holds fails, so the remaps of its failed erases are
  // written and its retire mark is set before the table rewrite and the pool decision.
  assign remap_start = state_q == ERASE_IDLE && swept && !hold && !retire_sweeping_q &&
      fail_remap_valid;
  assign fail_remap_ready = remap_start;
  assign gc_blk_erased_ready = state_q == ERASE_IDLE && swept && !hold && !retire_sweeping_q &&
      !fail_busy && !fail_remap_valid;
  assign retire_read = gc_blk_erased_valid && gc_blk_erased_ready;
  assign erased_out_of_range = gc_blk_erased_valid && 32'(gc_blk_erased.sb) >= SUPERBLOCKS;
  assign erase_valid = state_q == ERASE_COUNT;
  assign erase_sb = sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ERASE_IDLE;
      counted_q <= 1'b0;
      ops_left_q <= '0;
    end else begin
      if (erase_done) begin
        counted_q <= 1'b1;
      end
      unique case (state_q)
        ERASE_IDLE: begin
          counted_q <= 1'b0;
          if (gc_blk_erased_valid && gc_blk_erased_ready) begin
            state_q <= ERASE_COUNT;
          end else if (remap_start) begin
            state_q <= REMAP_LINES;
          end
        end
        // Operations queued ahead of the count reset must reach the line table first
        ERASE_COUNT: begin
          if (erase_ready) begin
            state_q <= ERASE_DRAIN;
            ops_left_q <= op_queued - OP_COUNT_W'(op_pop);
          end
        end
        ERASE_DRAIN: begin
          if (op_pop && ops_left_q != '0) begin
            ops_left_q <= ops_left_q - 1'b1;
          end
          if (counted_q && ops_left_q == '0) begin
            state_q <= ERASE_LINES;
          end
        end
        ERASE_LINES: begin
          if (!guard_lines_busy) begin
            state_q <= ERASE_TABLE;
          end
        end
        ERASE_TABLE: begin
          if (table_done) begin
            state_q <= ERASE_RELEASE;
          end
        end
        // A retired superblock skips the pool
        ERASE_RELEASE: begin
          if (retiring ? retire_clear : release_ready) begin
            state_q <= ERASE_IDLE;
          end
        end
        REMAP_LINES: begin
          if (!guard_lines_busy) begin
            state_q <= REMAP_READ;
          end
        end
        REMAP_READ: begin
          if (remap_read_sent) begin
            state_q <= REMAP_DATA;
          end
        end
        REMAP_DATA: begin
          if (remap_line_here) begin
            state_q <= REMAP_JOURNAL;
          end
        end
        // The entry is written only once mm_fail has its JR_REMAP acknowledged
        REMAP_JOURNAL: begin
          if (!remap_needs_write) begin
            state_q <= REMAP_DONE;
          end else if (remap_write) begin
            state_q <= REMAP_WRITE;
          end
        end
        REMAP_WRITE: begin
          if (remap_line_written) begin
            state_q <= REMAP_RESPONSE;
          end
        end
        REMAP_RESPONSE: begin
          if (b_valid) begin
            state_q <= (remap_result_q == REMAP_WRITTEN) ? REMAP_BITMAP : REMAP_DONE;
          end
        end
        REMAP_BITMAP: begin
          if (bitmap_ready) begin
            state_q <= REMAP_DONE;
          end
        end
        REMAP_DONE: state_q <= ERASE_IDLE;
        default: state_q <= ERASE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (gc_blk_erased_valid && gc_blk_erased_ready) begin
      sb_q <= SB_W'(gc_blk_erased.sb);
    end
    if (erase_done) begin
      erase_count_q <= erase_count;
    end
  end

  assign guard_valid = state_q == ERASE_LINES || state_q == ERASE_TABLE ||
      (state_q >= REMAP_LINES && state_q <= REMAP_RESPONSE);
  assign guard_sb = remap_active ? SB_W'(remap_q.sb) : sb_q;
  assign table_active = state_q == ERASE_TABLE || state_q == REMAP_READ || state_q == REMAP_DATA;
  assign release_valid = state_q == ERASE_RELEASE && !retiring;
  assign release_sb = sb_q;
  assign quiet = state_q == ERASE_IDLE;

  // LINE READS
  // A read is reserved only with room for its write, so read data is always taken.
  logic [LINE_COUNT_W-1:0] lines_read_q;
  logic [1:0] reads_out_q;
  logic slot_busy_q;  // slot 0; slot 1 is free whenever fewer than two reads are out
  logic [MM_DRAM_ADDR_W-1:0] slot_addr_q[READS];
  logic ar_pending_q;
  logic [$clog2(READS)-1:0] ar_slot_q;
  logic [MM_DRAM_ADDR_W-1:0] next_addr_q;
  logic [$clog2(READS+1)-1:0] write_count;
  logic reserve;
  logic [$clog2(READS)-1:0] free_slot;
  logic [$clog2(READS)-1:0] r_slot;
  logic r_here;

  assign free_slot = slot_busy_q ? 1'b1 : 1'b0;
  assign reserve = state_q == ERASE_TABLE && !ar_pending_q &&
      lines_read_q != LINE_COUNT_W'(LINES) && 3'(reads_out_q) + 3'(write_count) < 3'(READS) &&
      5'(delta_reads) + 5'(reads_out_q) < 5'(LINE_READS);
  assign r_here = r_valid && !remap_active;
  assign r_slot = r.id[$clog2(READS)-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_found_q <= 1'b0;
    end else if (state_q == ERASE_LINES) begin
      retire_found_q <= 1'b0;
    end else if (r_here) begin
      for (int e = 0; e < ENTRIES_PER_LINE; e++) begin
        if ((r.data[e*64+STATE_LSB+:3] & STATE_RETIRED) != '0) begin
          retire_found_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_read_q <= '0;
      reads_out_q  <= '0;
      slot_busy_q  <= 1'b0;
      ar_pending_q <= 1'b0;
    end else begin
      if (state_q == ERASE_LINES) begin
        lines_read_q <= '0;
      end else if (reserve) begin
        lines_read_q <= lines_read_q + 1'b1;
      end
      if (reserve != r_here) begin
        reads_out_q <= reserve ? reads_out_q + 1'b1 : reads_out_q - 1'b1;
      end
      if (reserve && free_slot == 1'b0) begin
        slot_busy_q <= 1'b1;
      end else if (r_here && r_slot == 1'b0) begin
        slot_busy_q <= 1'b0;
      end
      if (reserve) begin
        ar_pending_q <= 1'b1;
      end else if (ar_ready) begin
        ar_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ERASE_LINES) begin
      next_addr_q <= blk_base + (MM_DRAM_ADDR_W'(32'(sb_q) * LINES) << LINE_BYTES_W);
    end else if (reserve) begin
      next_addr_q <= next_addr_q + (MM_DRAM_ADDR_W'(1) << LINE_BYTES_W);
      slot_addr_q[free_slot] <= next_addr_q;
      ar_slot_q <= free_slot;
    end
  end

  assign ar_valid = ar_pending_q || (state_q == REMAP_READ && remap_read_room);
  assign ar.id = MM_DRAM_LID_W'(ID_BASE) + (remap_active ? '0 : MM_DRAM_LID_W'(ar_slot_q));
  assign ar.addr = remap_active ? remap_line_addr : slot_addr_q[ar_slot_q];
  assign ar.len = '0;

  // LINE WRITES
  // Each entry takes the new erase count and a zero valid count, and keeps its other fields.
  line_write_t write_in;
  line_write_t write_head;
  logic write_head_valid;
  logic write_pop;
  logic aw_sent_q;
  logic w_sent_q;
  logic aw_done;
  logic w_done;
  logic [LINE_COUNT_W-1:0] writes_out_q;

  always_comb begin
    write_in.addr = slot_addr_q[r_slot];
    write_in.data = r.data;
    for (int e = 0; e < ENTRIES_PER_LINE; e++) begin
      write_in.data[e*64+ERASE_LSB+:MM_ERASE_W] = erase_count_q;
      write_in.data[e*64+VALID_LSB+:VALID_W] = '0;
      if (r.data[e*64+SPARE_LSB+:MM_PBLOCK_W] != MM_NO_SPARE) begin
        write_in.data[e*64+SWITCH_LSB+:MM_PAGE_W] = '0;
      end
    end
  end

  mm_fifo #(
      .WIDTH($bits(line_write_t)),
      .DEPTH(READS)
  ) u_write_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (r_here),
      .in_ready   (write_fifo_ready),
      .in_data    (write_in),
      .out_valid  (write_head_valid),
      .out_ready  (write_pop),
      .out_data   (write_head),
      .count      (write_count),
      .almost_full(write_almost_full)
  );

  assign aw_done = aw_sent_q || (aw_valid && aw_ready);
  assign w_done = w_sent_q || (w_valid && w_ready);
  assign write_pop = write_head_valid && aw_done && w_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent_q <= 1'b0;
      w_sent_q <= 1'b0;
      writes_out_q <= '0;
    end else begin
      if (write_pop) begin
        aw_sent_q <= 1'b0;
        w_sent_q  <= 1'b0;
      end else if (write_head_valid) begin
        aw_sent_q <= aw_done;
        w_sent_q  <= w_done;
      end
      if (write_pop != (b_valid && !remap_active)) begin
        writes_out_q <= write_pop ? writes_out_q + 1'b1 : writes_out_q - 1'b1;
      end
    end
  end

  assign aw_valid = (write_head_valid && !aw_sent_q) || (state_q == REMAP_WRITE && !remap_aw_sent_q);
  assign aw.id = MM_DRAM_LID_W'(ID_BASE);
  assign aw.addr = remap_active ? remap_line_addr : write_head.addr;
  assign aw.len = '0;
  assign w_valid = (write_head_valid && !w_sent_q) || (state_q == REMAP_WRITE && !remap_w_sent_q);
  assign w.data = remap_active ? remap_line_q : write_head.data;
  assign w.strb = remap_active ? MM_DRAM_STRB_W'(8'hFF) << (32'(remap_lane) * 8) : '1;
  assign w.last = 1'b1;

  assign table_done = lines_read_q == LINE_COUNT_W'(LINES) && reads_out_q == '0 &&
      !write_head_valid && writes_out_q == '0 && !ar_pending_q;

  // REMAP
  // One entry is rewritten with a read-modify-write of its line while the guard keeps the deltas
  // of its superblock out of the line table. Only its eight bytes are written.

  assign remap_active = state_q >= REMAP_LINES;
  assign remap_index = ENTRY_INDEX_W'((((32'(remap_q.sb) << DIE_W) | (32'(remap_q.die) &
      (DIES - 1))) << PLANE_W) | (32'(remap_q.plane) & (PLANES - 1)));
  assign remap_lane = remap_index[1:0];
  assign remap_line_addr = blk_base + (((MM_DRAM_ADDR_W'(remap_index) << ENTRY_BYTES_W) >>
      LINE_BYTES_W) << LINE_BYTES_W);
  assign remap_read_room = 5'(delta_reads) < 5'(LINE_READS);
  assign remap_read_sent = remap_read_room && ar_ready;
  assign remap_line_here = r_valid;
  assign remap_line_written = (remap_aw_sent_q || aw_ready) && (remap_w_sent_q || w_ready);
  assign remap_needs_write = remap_result_q == REMAP_WRITTEN || remap_mark_q;
  assign old_entry = r.data[32'(remap_lane)*64+:64];

  // A second switch within one erase cycle cannot be recorded. A failed page before the switch
  // page lies on the old block and is covered, a later one is a fail of the spare.
  // A refused remap sets the retired state in the entry, journaled like a remap, unless it is
  // already set.
  always_comb begin
    logic has_spare;
    logic switched;
    has_spare = old_entry[SPARE_LSB+:MM_PBLOCK_W] != MM_NO_SPARE;
    switched = has_spare && old_entry[SWITCH_LSB+:MM_PAGE_W] != '0;
    new_entry = old_entry;
    new_entry[STATE_LSB+:3] = old_entry[STATE_LSB+:3] | STATE_RETIRED;
    if (!remap_q.erase && switched) begin
      new_result = (remap_q.failed_page < old_entry[SWITCH_LSB+:MM_PAGE_W]) ? REMAP_COVERED :
          REMAP_REFUSED;
    end else if (!remap_q.spare_ok) begin
      new_result = REMAP_REFUSED;
    end else begin
      new_result = REMAP_WRITTEN;
      if (!remap_q.erase && has_spare) begin
        new_entry[0+:MM_PBLOCK_W] = old_entry[SPARE_LSB+:MM_PBLOCK_W];
      end
      new_entry[SPARE_LSB+:MM_PBLOCK_W] = remap_q.spare;
      new_entry[SWITCH_LSB+:MM_PAGE_W] = remap_q.erase ? '0 : remap_q.switch_page;
      new_entry[STATE_LSB+:3] = STATE_REMAPPED | (old_entry[STATE_LSB+:3] & STATE_RETIRED);
    end
  end

  always_ff @(posedge clk) begin
    if (remap_start) begin
      remap_q <= fail_remap;
    end
    if (state_q == REMAP_DATA && remap_line_here) begin
      remap_line_q <= '0;
      remap_line_q[32'(remap_lane)*64+:64] <= new_entry;
      remap_result_q <= new_result;
      remap_mark_q <= new_result == REMAP_REFUSED &&
          (old_entry[STATE_LSB+:3] & STATE_RETIRED) == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_aw_sent_q <= 1'b0;
      remap_w_sent_q  <= 1'b0;
    end else if (state_q != REMAP_WRITE || remap_line_written) begin
      remap_aw_sent_q <= 1'b0;
      remap_w_sent_q  <= 1'b0;
    end else begin
      remap_aw_sent_q <= remap_aw_sent_q || aw_ready;
      remap_w_sent_q  <= remap_w_sent_q || w_ready;
    end
  end

  assign bitmap_valid = state_q == REMAP_BITMAP;
  assign bitmap = '{sb: remap_q.sb, die: remap_q.die, plane: remap_q.plane};
  assign remap_entry_valid = state_q == REMAP_JOURNAL && remap_needs_write;
  assign remap_entry = blk_map_t'(remap_line_q[32'(remap_lane)*64+:$bits(blk_map_t)]);
  assign remap_done_valid = state_q == REMAP_DONE;
  assign remap_done = remap_result_q;

endmodule
